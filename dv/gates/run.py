#!/usr/bin/env python3
"""Gate-level simulation of the synthesized netlist in Icarus: reset from X and one top-level test."""

import argparse
import json
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

GATES_DIR = Path(__file__).resolve().parent
DV_DIR = GATES_DIR.parent
REPO_DIR = DV_DIR.parent
sys.path.insert(0, str(DV_DIR / "tests"))
import run_suite  # noqa: E402

CELL_FILES = ("*RVT*.v", "empty.v")
# Icarus ignores the specify blocks of the cell models, which it cannot all parse, and runs the
# assertions of the macro models that it supports
ICARUS_OPTIONS = ["-gno-specify", "-gsupported-assertions"]
TIMESCALE = ("1ns", "1ps")
COMPILE_TIMEOUT = 3600
INITIALISERS = re.compile(r"\binitial\b|\$readmem")


def cell_models():
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        raise SystemExit("gates: FLOW_HOME is not set")
    folder = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    files = sorted({path for pattern in CELL_FILES for path in folder.glob(pattern)})
    if not any("RVT" in path.name for path in files) or not (folder / "empty.v").is_file():
        raise SystemExit(f"gates: no ASAP7 RVT cell models in {folder}")
    return files


def macro_models():
    """The macro models of rtl/gv_macros.f, without the tiles that synthesis has already mapped."""
    listing = REPO_DIR / "rtl" / "gv_macros.f"
    files = []
    for line in listing.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("macros/"):
            files.append(REPO_DIR / "rtl" / line)
    if not files:
        raise SystemExit(f"gates: no macro models listed in {listing}")
    return files


def check_no_initial_state(files):
    """Every model and the netlist must leave flops and memory words at X."""
    problems = []
    for path in files:
        hits = sum(1 for line in path.read_text(errors="replace").splitlines()
                   if INITIALISERS.search(line.split("//")[0]))
        if hits:
            problems.append(f"{path.name} ({hits} lines)")
    return problems


def build(runner, sources, sim_dir):
    start = time.monotonic()
    runner.build(
        sources=[str(path) for path in sources],
        hdl_toplevel="gv_top",
        build_args=ICARUS_OPTIONS,
        build_dir=str(sim_dir),
        timescale=TIMESCALE,
        always=True,
        log_file=str(sim_dir / "compile.log"),
    )
    return time.monotonic() - start


def run_part(args):
    """Child process: one cocotb run on the compiled netlist."""
    from cocotb_tools.runner import get_runner

    runner = get_runner("icarus")
    runner.build_dir = Path(args.sim_dir)
    test_dir = Path(args.test_dir)
    test_dir.mkdir(parents=True, exist_ok=True)
    env = {"GATES_NETLIST": args.netlist, "GV_BUILD": args.build, "GV_SEED": str(args.seed)}
    if args.part == "reset":
        module, test_filter = "test_gate_reset", None
        env.update(GATES_RESET_CYCLES=str(args.reset_cycles), GATES_IDLE_CYCLES=str(args.idle_cycles),
                   GATES_SUMMARY=str(test_dir / "reset_summary.json"))
        path = [str(GATES_DIR)]
    else:
        module, _, name = args.test.partition(".")
        test_filter = f"^{module}\\.{name}$"
        path = [str(DV_DIR / "tb"), str(DV_DIR / "tests")]
    # The runner hands its own sys.path to the simulator as PYTHONPATH
    sys.path[:0] = path
    env["PYTHONDONTWRITEBYTECODE"] = "1"
    os.environ.update(env)
    runner.test(
        test_module=module,
        hdl_toplevel="gv_top",
        hdl_toplevel_lang="verilog",
        test_filter=test_filter,
        seed=args.seed,
        extra_env=env,
        build_dir=str(args.sim_dir),
        test_dir=str(test_dir),
        results_xml=str(test_dir / "results.xml"),
        timescale=TIMESCALE,
    )
    return 0


def simulated_ns(results):
    from xml.etree import ElementTree

    if not results.is_file():
        return None
    cases = ElementTree.parse(results).getroot().findall(".//testcase")
    return sum(float(case.get("sim_time_ns", 0.0)) for case in cases) or None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="synthesized netlist of gv_top")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--build", default="large", choices=("large", "small"))
    parser.add_argument("--test", default="test_order.OrderMarksPastQueuedCuts", help="module.Test of dv/tests")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reset-cycles", type=int, default=1)
    parser.add_argument("--idle-cycles", type=int, default=1000)
    parser.add_argument("--timeout", type=int, default=7200, help="seconds per simulation")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", choices=("reset", "test"), help="run one of the two checks")
    parser.add_argument("--part", choices=("reset", "test"), help=argparse.SUPPRESS)
    parser.add_argument("--sim-dir", help=argparse.SUPPRESS)
    parser.add_argument("--test-dir", help=argparse.SUPPRESS)
    args = parser.parse_args()
    if args.part:
        return run_part(args)

    for signum in (signal.SIGTERM, signal.SIGINT):
        signal.signal(signum, run_suite.stop_running)
    netlist = Path(args.netlist).resolve()
    if not netlist.is_file():
        print(f"gates: no netlist at {args.netlist}, run make synth first", file=sys.stderr)
        return 1
    out = Path(args.build_dir).resolve()
    sim_dir = out / "sim"
    sim_dir.mkdir(parents=True, exist_ok=True)
    cells = cell_models()
    macros = macro_models()
    print(f"gates: netlist {netlist} ({netlist.stat().st_size / 1e6:.1f} MB)")
    print(f"gates: cell models {', '.join(path.name for path in cells)}")
    print(f"gates: {len(macros)} macro models from rtl/gv_macros.f")

    initialised = check_no_initial_state([netlist, *cells, *macros])
    if initialised:
        print(f"gates: FAILED, state initialised in {', '.join(initialised)}")
        return 1
    print("gates: no initial block or $readmem in the netlist, cell or macro models")

    # Netlist and macro models first, so that they take the default time scale and not a cell file's
    from cocotb_tools.runner import get_runner

    print(f"gates: compiling with iverilog {' '.join(ICARUS_OPTIONS)}")
    compile_seconds = 0.0
    try:
        compile_seconds = build(get_runner("icarus"), [netlist, *macros, *cells], sim_dir)
    except (SystemExit, RuntimeError, subprocess.CalledProcessError) as error:
        print(f"gates: FAILED, compile error ({error}), see {sim_dir / 'compile.log'}")
        return 1
    print(f"gates: compiled in {compile_seconds:.0f} s")

    parts = {
        "reset": f"reset from X, {args.reset_cycles} reset cycles, {args.idle_cycles} idle cycles",
        "test": f"tests/{args.test} (build {args.build}, seed {args.seed})",
    }
    if args.only:
        parts = {args.only: parts[args.only]}

    def run(part):
        test_dir = out / part
        test_dir.mkdir(parents=True, exist_ok=True)
        results = test_dir / "results.xml"
        results.unlink(missing_ok=True)
        log_path = test_dir / "run.log"
        command = [sys.executable, str(Path(__file__).resolve()), "--part", part, "--netlist", str(netlist),
                   "--build-dir", str(out), "--build", args.build, "--test", args.test, "--seed", str(args.seed),
                   "--reset-cycles", str(args.reset_cycles), "--idle-cycles", str(args.idle_cycles),
                   "--sim-dir", str(sim_dir), "--test-dir", str(test_dir)]
        start = time.monotonic()
        with open(log_path, "w") as log:
            returncode, cpu = run_suite.run_group(command, log, args.timeout, cwd=test_dir)
        seconds = time.monotonic() - start
        status = "timeout" if returncode is None else run_suite.outcome(results)
        if status == "pass" and returncode != 0:
            status = "fail"
        return part, status, seconds, cpu, simulated_ns(results), log_path

    failed = 0
    with ThreadPoolExecutor(max(1, min(args.jobs, len(parts)))) as pool:
        for part, status, seconds, cpu, sim_ns, log_path in pool.map(run, parts):
            cycles = f", {sim_ns * 1000 / 1666:.0f} cycles simulated" if sim_ns else ""
            print(f"gates: {parts[part]}: {status}, {seconds:.0f} s ({cpu:.0f} s CPU){cycles}, log {log_path}")
            if part == "reset":
                summary_path = out / part / "reset_summary.json"
                if summary_path.is_file():
                    summary = json.loads(summary_path.read_text())
                    print(f"gates:   {len(summary['control_outputs'])} control outputs "
                          f"({', '.join(summary['control_outputs'])}) and {summary['payload_outputs']} "
                          f"payload outputs, {summary['failures']} failures")
                    for line in summary["first_failures"]:
                        print(f"gates:   {line}")
            failed += status != "pass"
    print(f"gates: {len(parts) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
