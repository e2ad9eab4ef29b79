#!/usr/bin/env python3
"""Run every unit test folder and every top-level test under dv/ in one pool, and summarise."""

import argparse
import fnmatch
import hashlib
import heapq
import json
import os
import re
import signal
import subprocess
import sys
import threading
import time
import traceback
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

DV_DIR = Path(__file__).resolve().parent
GROUPS = ("unit", "tests")
# Variables of a calling make stay out of the folder runs, see dv/mutants/run.py
INHERITED = ("MAKEFLAGS", "MFLAGS", "MAKEOVERRIDES", "MAKELEVEL", "BUILD_DIR")

sys.path.insert(0, str(DV_DIR / "tests"))
import run_suite  # noqa: E402

IGNORED = ("build", "sim_build", "__pycache__", "results.xml", "*.vcd", "*.fst", "*.pyc")
KNOWN_ID = re.compile(r"^(unit/[\w.-]+|tests|tests/test_\w+\.\w+)$")
# A folder's default target that builds several variants makes them one after another
VARIANT_LINE = re.compile(r"^\t\$\(MAKE\) VARIANT=(\S+)(.*)$", re.MULTILINE)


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
            if only and not any(test_id.startswith(prefix) or prefix.startswith(test_id + "/")
                                for prefix in only):
                continue
            if is_test_folder(folder):
                tests.append((test_id, folder))
    return tests


def read_known_issues():
    """Known issues by test id. Every line must name a test that exists, with a reason."""
    known = {}
    problems = []
    path = DV_DIR / "known_issues.txt"
    if not path.is_file():
        return known, problems
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        test_id, _, reason = line.partition(" ")
        where = f"known_issues.txt line {number}: {test_id}"
        if not reason.strip():
            problems.append(f"{where} has no reason")
        elif not KNOWN_ID.match(test_id):
            problems.append(f"{where} is not a folder or tests/<module>.<test>")
        elif not known_test_exists(test_id):
            problems.append(f"{where} names no existing test")
        known[test_id] = reason.strip()
    return known, problems


def known_test_exists(test_id):
    if test_id.startswith("tests/"):
        module, _, name = test_id.removeprefix("tests/").partition(".")
        return (DV_DIR / "tests" / f"{module}.py").is_file() and name in run_suite.tests_in(module)
    return is_test_folder(DV_DIR / test_id)


def assertions_enabled(folder):
    """A folder must build through common.mk or pass --assert itself."""
    text = ""
    for path in [folder / "Makefile", *folder.glob("test_*.py")]:
        if path.is_file():
            text += path.read_text()
    return "common.mk" in text or "--assert" in text or "gv_runner" in text


def folder_env(seed, build_dir, compile_jobs):
    env = dict(os.environ)
    env["GV_JOBS"] = str(compile_jobs)
    env["SEED"] = str(seed)
    env["COCOTB_RANDOM_SEED"] = str(seed)
    env["GV_BUILD_DIR"] = str(build_dir)
    env["PYTHONDONTWRITEBYTECODE"] = "1"
    return env


def run_one(folder, seed, build_dir, timeout, log_path, compile_jobs, make_args=()):
    env = folder_env(seed, build_dir, compile_jobs)
    if (folder / "Makefile").is_file():
        command = ["make", "-C", str(folder), *make_args]
    else:
        command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", str(folder)]
    with open(log_path, "w") as log:
        returncode, cpu = run_suite.run_group(command, log, timeout, env=env, cwd=folder)
    if returncode is None:
        return "timeout", cpu
    return ("pass" if returncode == 0 else "fail"), cpu


def builds_through_common(folder):
    makefile = folder / "Makefile"
    return makefile.is_file() and "common.mk" in makefile.read_text()


def folder_variants(folder):
    """(variant, extra make targets) for each variant the folder's default target makes."""
    found = [(name, rest.split()) for name, rest in VARIANT_LINE.findall((folder / "Makefile").read_text())]
    return found or [("", [])]


def model_info(folder, variant, env):
    """The model key and model folder of one folder variant."""
    command = ["make", "-s", "--no-print-directory", "-C", str(folder), "model-info"]
    if variant:
        command.append(f"VARIANT={variant}")
    listed = subprocess.run(command, capture_output=True, text=True, env=env)
    info = {}
    for line in listed.stdout.splitlines():
        name, _, value = line.partition(" ")
        info[name] = value.strip()
    if listed.returncode or not info.get("key") or not info.get("dir"):
        raise RuntimeError(f"make -C {folder} model-info failed: {listed.stderr.strip()}")
    return info


def suite_specs(folder, build_dir):
    """The build:module,... lists that the top-level Makefile runs."""
    listed = subprocess.run(["make", "-s", "--no-print-directory", "-C", str(folder), "suites",
                             f"GV_BUILD_DIR={build_dir}"],
                            capture_output=True, text=True)
    specs = listed.stdout.split()
    if listed.returncode or not specs:
        raise RuntimeError(f"make -C {folder} suites failed: {listed.stderr.strip()}")
    return specs


class Pool:
    """Worker threads taking the longest ready job first. A job may queue further jobs."""

    def __init__(self, workers, on_error):
        self.workers = max(1, workers)
        self.on_error = on_error
        self.ready = []
        self.active = 0
        self.count = 0
        self.condition = threading.Condition()

    def submit(self, estimate, test_id, job):
        with self.condition:
            heapq.heappush(self.ready, (-estimate, self.count, test_id, job))
            self.count += 1
            self.condition.notify()

    def work(self):
        while True:
            with self.condition:
                while not self.ready and self.active:
                    self.condition.wait()
                if not self.ready:
                    self.condition.notify_all()
                    return
                _, _, test_id, job = heapq.heappop(self.ready)
                self.active += 1
            try:
                job()
            except Exception:
                self.on_error(test_id, traceback.format_exc())
            finally:
                with self.condition:
                    self.active -= 1
                    self.condition.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.work) for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build-dir", default=str(DV_DIR.parent / "build"))
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test folder")
    parser.add_argument("--test-timeout", type=int, default=900, help="seconds per top-level test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="folders, top-level tests and model builds run at once")
    parser.add_argument("only", nargs="*", help="test id prefixes, e.g. unit/gv_fifo or tests/test_hold")
    args = parser.parse_args()

    for name in INHERITED:
        os.environ.pop(name, None)
    for signum in (signal.SIGTERM, signal.SIGINT):
        signal.signal(signum, run_suite.stop_running)
    build_dir = Path(args.build_dir).resolve()
    log_dir = build_dir / "test_logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    tests = find_tests(args.only)
    known, problems = read_known_issues()
    fingerprint = tree_fingerprint(DV_DIR.parent)
    if not tests:
        print("test: no test folders found under dv/unit or dv/tests")
        return 1

    # Longest first, by the CPU seconds of the last run or else those kept in dv/durations.json.
    # CPU time does not depend on what else the machine runs, wall time does.
    status_path = build_dir / "test_status.json"
    previous = json.loads(status_path.read_text()) if status_path.is_file() else {}
    estimates = json.loads((DV_DIR / "durations.json").read_text())
    estimates.update(previous.get("cpu", {}))
    seconds = dict(previous.get("seconds", {}))

    # A model build runs several compilers in one job slot. The two top-level builds gate most
    # of the run, so they take more.
    folder_compile_jobs = max(1, args.jobs // 4)
    suite_compile_jobs = max(1, args.jobs // 2)

    results = {}
    cpu_seconds = dict(previous.get("cpu", {}))
    lock = threading.Lock()

    def crashed(test_id, trace):
        log_path = log_dir / (test_id.replace("/", "_") + ".runner.log")
        log_path.write_text(trace)
        record(test_id, "error", 0.0, log_path)

    pool = Pool(args.jobs, crashed)

    def known_for(test_id):
        """The known issue that covers a test, a folder or a job of a folder."""
        if test_id in known:
            return test_id
        folder_id = "/".join(test_id.split("/")[:2])
        return folder_id if folder_id in known and test_id.startswith("unit/") else None

    def record(test_id, status, elapsed, log_path, cpu=0.0):
        verdict = ""
        if status != "pass":
            verdict = f"known issue, log {log_path}" if known_for(test_id) else f"FAILED, log {log_path}"
        elif test_id in known:
            verdict = "passes, remove it from known_issues.txt"
        with lock:
            results[test_id] = (status, elapsed, log_path)
            seconds[test_id] = round(elapsed, 1)
            cpu_seconds[test_id] = round(cpu, 1)
            print(f"test: {test_id:44} {status:8} {elapsed:7.1f} s {cpu:7.1f} s CPU  {verdict}", flush=True)

    def folder_job(test_id, folder, make_args=()):
        def job():
            log_path = log_dir / (test_id.replace("/", "_") + ".log")
            start = time.monotonic()
            cpu = 0.0
            if assertions_enabled(folder):
                status, cpu = run_one(folder, args.seed, build_dir, args.timeout, log_path, folder_compile_jobs,
                                      make_args)
            else:
                log_path.write_text("assertions are not enabled: include dv/common.mk or pass --assert\n")
                status = "fail"
            record(test_id, status, time.monotonic() - start, log_path, cpu)
        return job

    # Folder variants that build the same model (same top, options and sources) share one
    # compile job. Once it is built, each variant runs its tests on it as a job of its own.
    def model_job(members):
        compile_id = f"{members[0]['id']}.compile"
        model_dir = members[0]["info"]["dir"]
        keep = [f"SIM_BUILD={model_dir}", "-o", f"{model_dir}/Vtop.mk", "-o", f"{model_dir}/Vtop"]

        def job():
            first = members[0]
            log_path = log_dir / (compile_id.replace("/", "_") + ".log")
            start = time.monotonic()
            status, cpu = run_one(first["folder"], args.seed, build_dir, args.timeout, log_path,
                                  folder_compile_jobs, [*first["args"], f"SIM_BUILD={model_dir}", "model"])
            record(compile_id, status, time.monotonic() - start, log_path, cpu)
            if status != "pass":
                return
            for member in members:
                pool.submit(estimates.get(member["id"], 0.0), member["id"],
                            folder_job(member["id"], member["folder"], [*member["args"], *keep]))
        return compile_id, job

    def plan_models(folders):
        """Models by key with the folder variants that use them, and the variants that run whole."""
        env = folder_env(args.seed, build_dir, folder_compile_jobs)
        members = []
        plain = []
        for test_id, folder in folders:
            for variant, targets in folder_variants(folder):
                member_id = f"{test_id}/{variant or 'tests'}"
                variant_args = [f"VARIANT={variant}"] if variant else []
                if targets:
                    plain.append((member_id, folder, [*variant_args, *targets]))
                else:
                    members.append({"id": member_id, "folder": folder, "args": variant_args, "variant": variant})
        with ThreadPoolExecutor(max(1, args.jobs)) as planner:
            infos = planner.map(lambda member: model_info(member["folder"], member["variant"], env), members)
            for member, info in zip(members, infos):
                member["info"] = info
        models = {}
        for member in members:
            models.setdefault(member["info"]["key"], []).append(member)
        return models, plain

    # The top-level tests share the pool: each build compiles once, then every test of it is
    # its own job on that model
    def compile_job(suite):
        def job():
            start = time.monotonic()
            error = suite.compile()
            compile_id = f"tests/compile.{suite.label}"
            log_path = suite.out / "logs" / "compile.log"
            record(compile_id, "fail" if error else "pass", time.monotonic() - start, log_path,
                   suite.compile_cpu)
            if error:
                return
            for module in suite.modules:
                names = run_suite.tests_in(module)
                if not names:
                    record(f"tests/{module}", "error", 0.0, DV_DIR / "tests" / f"{module}.py")
                for name in names:
                    test_id = f"tests/{module}.{name}"
                    if args.only and not any(test_id.startswith(prefix) or prefix == "tests"
                                             for prefix in args.only):
                        continue
                    pool.submit(estimates.get(test_id, 0.0), test_id, test_job(suite, module, name, test_id))
        return job

    def test_job(suite, module, name, test_id):
        def job():
            status, elapsed, log_path, cpu = suite.run(module, name, args.test_timeout)
            record(test_id, status, elapsed, log_path, cpu)
        return job

    folder_ids = []
    modelled = []
    for test_id, folder in tests:
        folder_ids.append(test_id)
        if builds_through_common(folder) and not (folder / "run_suite.py").is_file():
            modelled.append((test_id, folder))
        elif (folder / "run_suite.py").is_file():
            make_args = [f"SEED={args.seed}", f"GV_BUILD_DIR={build_dir}", f"GV_JOBS={suite_compile_jobs}"]
            try:
                specs = suite_specs(folder, build_dir)
            except RuntimeError as error:
                print(f"test: {error}")
                return 1
            for spec in specs:
                modules = spec.partition(":")[2].split(",")
                if args.only and not any(prefix == "tests" or prefix.startswith(f"tests/{module}")
                                         or f"tests/{module}".startswith(prefix)
                                         for prefix in args.only for module in modules):
                    continue
                suite = run_suite.Suite(spec, build_dir / "suite", make_args)
                pool.submit(float("inf"), f"tests/compile.{suite.label}", compile_job(suite))
        else:
            pool.submit(estimates.get(test_id, 0.0), test_id, folder_job(test_id, folder))
    try:
        models, plain = plan_models(modelled)
    except RuntimeError as error:
        print(f"test: {error}")
        return 1
    for member_id, folder, make_args in plain:
        pool.submit(estimates.get(member_id, 0.0), member_id, folder_job(member_id, folder, make_args))
    for members in models.values():
        compile_id, job = model_job(members)
        # A model gates its tests, so it starts as early as its whole chain needs
        chain = estimates.get(compile_id, 0.0) + sum(estimates.get(member["id"], 0.0) for member in members)
        pool.submit(chain, compile_id, job)
    pool.run()

    # Folder outcome for the top-level folder: every one of its tests and builds passed
    statuses = {test_id: status for test_id, (status, _, _) in results.items()}
    for test_id in folder_ids:
        if test_id not in statuses:
            members = [status for member, status in statuses.items() if member.startswith(test_id + "/")]
            statuses[test_id] = "pass" if members and all(status == "pass" for status in members) else "fail"

    # The mutant runner takes passing folders of this tree and seed as its baselines
    folders = previous.get("folders", {}) if previous.get("tree") == fingerprint and previous.get("seed") == args.seed else {}
    folders.update({test_id: statuses[test_id] for test_id in folder_ids})
    status_path.write_text(json.dumps({"tree": fingerprint, "seed": args.seed, "folders": folders,
                                       "seconds": seconds, "cpu": cpu_seconds}, indent=1, sort_keys=True))

    # Summary: failures, then every known issue with this run's outcome
    failed = sorted(test_id for test_id, (status, _, _) in results.items()
                    if status != "pass" and not known_for(test_id))
    passed = sum(1 for test_id, (status, _, _) in results.items()
                 if status == "pass" and "/compile." not in test_id and not test_id.endswith(".compile"))
    print()
    for test_id in failed:
        status, _, log_path = results[test_id]
        print(f"test: FAILED {test_id} ({status}), log {log_path}")
    print(f"test: known issues, dv/known_issues.txt ({len(known)}):")
    for test_id, reason in known.items():
        if test_id in results:
            outcome = "fails" if results[test_id][0] != "pass" else "PASSES, remove the line"
        elif test_id in statuses:
            outcome = "fails" if statuses[test_id] != "pass" else "PASSES, remove the line"
        else:
            outcome = "not run here"
        print(f"test:   {test_id} [{outcome}] {reason}")
    for problem in problems:
        print(f"test: {problem}")
    known_failed = sum(1 for test_id, (status, _, _) in results.items() if status != "pass" and known_for(test_id))
    print(f"test: {known_failed} known issues failed as listed, {len(problems)} problems in known_issues.txt")
    this_run = sum(cpu_seconds[test_id] for test_id in results)
    print(f"test: {this_run / 60:.1f} CPU minutes in test folders, builds and tests")
    print(f"test: {passed} passed, {len(failed)} failed")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
