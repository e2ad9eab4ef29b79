#!/usr/bin/env python3
"""Unit-by-unit layout of the block with the stock ORFS flow, and its summary."""

import argparse
import json
import os
import re
import shlex
import signal
import subprocess
import sys
import tempfile
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
UNITS_FILE = REPO / "syn" / "pnr_units.txt"
CONFIG = REPO / "syn" / "config.mk"
CHECK_TCL = REPO / "syn" / "pnr_check.tcl"
BUILDS = ("large", "small")
TOP = "gv_top"
CLOCK_PERIOD = 1667.0
CORNERS = ("WC", "BC")
CELL_LIMIT = 40000
STANDARD_CELL = re.compile(r"_ASAP7_75t_[RLS]$")
MACRO = re.compile(r"^(fakeram|fakeregfile)")


class ReportError(Exception):
    pass


@dataclass
class Unit:
    module: str
    params: tuple
    line: int
    builds: list = field(default_factory=list)
    paths: list = field(default_factory=list)

    @property
    def name(self):
        return " ".join([self.module] + [f"{key}={value}" for key, value in self.params])

    @property
    def folder(self):
        text = "__".join([self.module] + [f"{key}_{value}" for key, value in self.params])
        return re.sub(r"[^A-Za-z0-9_]", "_", text)


def read_units(path):
    units = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) % 2 != 1:
            raise ReportError(f"{path.name}:{number}: a module name and name/value pairs expected")
        params = tuple(zip(fields[1::2], fields[2::2]))
        units.append(Unit(fields[0], params, number))
    names = [unit.name for unit in units]
    for name in names:
        if names.count(name) > 1:
            raise ReportError(f"{path.name}: {name} is listed twice")
    return units


# Elaboration with slang

def filelist_sources(build):
    """Sources and -G options of a build's file list, as the config reads them."""
    sources, options = [], []
    for line in (REPO / "rtl" / f"gv_{build}.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        (options if line.startswith("-") else sources).append(line)
    return [str(REPO / "rtl" / source) for source in sources], options


def elaborate(build, tops, scratch):
    """The compiled AST of the given top modules, with the build's -G options
    only for gv_top, so that other tops keep their own defaults."""
    sources, options = filelist_sources(build)
    macros = [str(REPO / "rtl" / line.strip()) for line in
              (REPO / "rtl" / "gv_macros.f").read_text().splitlines()
              if line.strip() and not line.strip().startswith("//")]
    json_file = Path(scratch) / f"ast_{build}_{len(tops)}.json"
    command = ["slang", "--quiet", "--relax-enum-conversions", "-DSYNTHESIS", "-DGV_ASAP7_MACROS"]
    if tops == [TOP]:
        command += options
    for top in tops:
        command += ["--top", top]
    command += sorted(set(sources + macros)) + ["--ast-json", str(json_file)]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise ReportError(f"slang failed on the {build} build:\n{result.stdout}{result.stderr}")
    return json.loads(json_file.read_text())


class Hierarchy:
    """Instances of an elaborated design, each with its module and parameters."""

    def __init__(self, ast):
        self.bodies = {}
        self._index(ast["design"])
        self.tops = []
        for member in ast["design"]["members"]:
            if member["kind"] == "Instance":
                self.tops.append(self._instance(member, ""))

    def _index(self, node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                self.bodies[str(node["addr"])] = node
            for value in node.values():
                self._index(value)
        elif isinstance(node, list):
            for value in node:
                self._index(value)

    def _instance(self, member, parent_path):
        body = member["body"]
        if isinstance(body, str):
            body = self.bodies[body.split()[0]]
        path = f"{parent_path}.{member['name']}" if parent_path else member["name"]
        params = {}
        for item in body["members"]:
            if item["kind"] == "Parameter" and item.get("isPort") and not item.get("isLocal"):
                params[item["name"]] = str(item.get("value"))
        children = []
        self._children(body, path, children)
        return {"path": path, "module": body["definition"].split()[-1], "params": params,
                "children": children}

    def _children(self, scope, path, children):
        for member in scope.get("members", []):
            kind = member["kind"]
            if kind == "Instance":
                children.append(self._instance(member, path))
            elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
                name = member["name"] or f"[{member.get('constructIndex', 0)}]"
                self._children(member, f"{path}.{name}" if member["name"] else path + name, children)
            elif kind in ("GenerateBlockArray", "InstanceArray"):
                self._children(member, f"{path}.{member['name']}", children)


@dataclass
class Coverage:
    errors: list = field(default_factory=list)
    parents: dict = field(default_factory=dict)

    def describe(self, module):
        """The instances of a module of the parent synthesis."""
        name = module.split("$")[0]
        return ", ".join(sorted(self.parents.get(name, {module})))


def check_coverage(units, scratch):
    """Match every instance below gv_top to a unit row, in both builds. An
    instance that is not a unit must be a parent whose children are covered."""
    coverage = Coverage()
    modules = sorted({unit.module for unit in units})
    defaults = {}
    for top in Hierarchy(elaborate("large", modules, scratch)).tops:
        defaults[top["module"]] = top["params"]
    missing = [module for module in modules if module not in defaults]
    if missing:
        coverage.errors.append(f"unit modules not found: {' '.join(missing)}")
        return coverage

    for build in BUILDS:
        tops = Hierarchy(elaborate(build, [TOP], scratch)).tops
        if len(tops) != 1:
            coverage.errors.append(f"{build} build: {len(tops)} top instances")
            continue
        stack = [tops[0]]
        while stack:
            instance = stack.pop()
            module = instance["module"]
            unit = None
            if module in defaults:
                changed = tuple((key, value) for key, value in instance["params"].items()
                                if defaults[module].get(key) != value)
                unit = next((unit for unit in units if unit.module == module
                             and dict(unit.params) == dict(changed)), None)
                if unit is None:
                    row = " ".join([module] + [f"{key} {value}" for key, value in changed])
                    coverage.errors.append(f"{build} build: {instance['path']} needs the row "
                                           f"'{row}'")
                    continue
            if unit is not None:
                if build not in unit.builds:
                    unit.builds.append(build)
                unit.paths.append(f"{build}:{instance['path']}")
            elif MACRO.match(module):
                coverage.errors.append(f"{build} build: macro {instance['path']} is in no unit")
            else:
                # Its cells, if any, count against the parents
                coverage.parents.setdefault(module, set()).add(instance["path"])
                stack.extend(instance["children"])
    for unit in units:
        if not unit.builds:
            coverage.errors.append(f"row {unit.line} ({unit.name}) matches no instance")
    return coverage


# ORFS runs

def flow_command(work, top, params, build, cores, extra):
    return ["make", "--no-print-directory", "-C", str(work), "-f",
            f"{os.environ['FLOW_HOME']}/Makefile", f"DESIGN_CONFIG={CONFIG}",
            f"WORK_HOME={work}", f"GV_BUILD={build}", f"GV_TOP={top}",
            f"GV_TOP_PARAMS={' '.join(f'{key} {value}' for key, value in params)}",
            f"NUM_CORES={cores}"] + extra


def run_logged(command, log, timeout):
    """Run a flow step in its own process group. Returns the exit code, or
    None after a time-out, when the whole group is killed."""
    with open(log, "a") as handle:
        handle.write("$ " + shlex.join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def nickname(module, build):
    return f"gavotte_cc_{build}" if module == TOP else module


def folders(work, module, build):
    name = nickname(module, build)
    return (work / "reports" / "asap7" / name / "base", work / "logs" / "asap7" / name / "base",
            work / "results" / "asap7" / name / "base")


class MemoryBudget:
    """Layouts start while their estimated peak memory fits, and a unit larger
    than the whole budget runs alone."""

    def __init__(self, total):
        self.total = total
        self.used = 0.0
        self.condition = threading.Condition()

    def acquire(self, amount):
        with self.condition:
            while self.used > 0 and self.used + amount > self.total:
                self.condition.wait()
            self.used += amount
        return amount

    def release(self, amount):
        with self.condition:
            self.used -= amount
            self.condition.notify_all()


# The pin placer puts a pin on every second M4 or M5 track (48 nm pitch) of
# the die edge, and we fill at most three quarters of those places
PIN_PITCH = 0.096
PIN_FILL = 0.75


def stat_ports_area(path):
    """Port bits and cell area of a flat synthesis, macros included."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    text = path.read_text()
    ports = re.search(r"^\s*(\d+)\s+(?:\S+\s+)?port bits$", text, re.M)
    area = re.findall(r"Chip area for (?:module|top module) '[^']*': ([0-9.]+)", text)
    if not ports or not area:
        raise ReportError(f"no port bits or chip area in {path}")
    return int(ports.group(1)), float(area[-1])


def flow_variable(work, unit, build, name):
    command = flow_command(work, unit.module, unit.params, build, 1, [f"print-{name}"])
    result = subprocess.run(command, capture_output=True, text=True)
    match = re.search(rf"^{name}: (\S+)$", result.stdout, re.M)
    if result.returncode != 0 or not match:
        raise ReportError(f"cannot read {name} of {unit.name} from the config")
    return float(match.group(1))


def pin_utilization(ports, area, margin):
    """Core utilization of a square die whose edge holds every port."""
    side = ports * PIN_PITCH / PIN_FILL / 4 - 2 * margin
    return 100 * area / (side * side) if side > 0 else 100.0


def memory_estimate(cells):
    # About 18 GB at 60,000 cells, with a floor for detailed route
    return 2.0 + 0.3 * cells / 1000


def layout_unit(unit, args, budget):
    work = args.pnr_dir / unit.folder
    if work.exists():
        subprocess.run(["rm", "-rf", str(work)], check=True)
    work.mkdir(parents=True)
    log = work / "flow.log"
    build = unit.builds[0]
    status = {"unit": unit.name, "steps": []}
    start = time.monotonic()
    deadline = start + args.timeout

    def step(name, targets):
        remaining = deadline - time.monotonic()
        if remaining <= 0:
            return None
        command = flow_command(work, unit.module, unit.params, build, args.cores,
                               ["SYNTH_HIERARCHICAL=0", f"POST_FINAL_REPORT_TCL={CHECK_TCL}"]
                               + floorplan + targets)
        code = run_logged(command, log, remaining)
        status["steps"].append({"step": name, "code": code})
        return code

    floorplan = []
    code = step("synth", ["synth"])
    if code == 0:
        reports, _, _ = folders(work, unit.module, build)
        try:
            cells, _ = stat_cells(reports / "synth_stat.txt")
            ports, area = stat_ports_area(reports / "synth_stat.txt")
            utilization = flow_variable(work, unit, build, "CORE_UTILIZATION")
            margin = flow_variable(work, unit, build, "CORE_MARGIN")
        except ReportError as error:
            status["error"] = str(error)
            code = 1
    if code == 0:
        # A unit with many ports for its area gets a larger die, so that the
        # pins fit along its edge
        needed = pin_utilization(ports, area, margin)
        if needed < utilization:
            floorplan = [f"CORE_UTILIZATION={int(needed * 10) / 10}"]
        status.update(ports=ports, core_utilization=min(utilization, int(needed * 10) / 10))
        held = budget.acquire(memory_estimate(cells))
        try:
            code = step("layout", ["finish"])
        finally:
            budget.release(held)
    status["code"] = code
    status["seconds"] = round(time.monotonic() - start)
    (work / "pnr_status.json").write_text(json.dumps(status, indent=1) + "\n")
    print(f"pnr: {unit.name}: " + ("timed out" if code is None else f"flow exit {code}")
          + f" after {status['seconds']} s", flush=True)


def glue_synthesis(units, build, args):
    """Synthesis of gv_top with every unit a black box, so that the cells left
    are the parents' own logic."""
    work = args.pnr_dir / f"glue_{build}"
    if work.exists():
        subprocess.run(["rm", "-rf", str(work)], check=True)
    work.mkdir(parents=True)
    _, _, results = folders(work, TOP, build)
    blackboxes = " ".join(sorted({unit.module for unit in units}))
    command = flow_command(work, TOP, (), build, args.cores,
                           ["SYNTH_HIERARCHICAL=1", "SYNTH_MINIMUM_KEEP_SIZE=0",
                            f"SYNTH_BLACKBOXES={blackboxes}", str(results / "1_2_yosys.v")])
    code = run_logged(command, work / "flow.log", args.timeout)
    status = {"code": code, "blackboxes": blackboxes.split()}
    (work / "pnr_status.json").write_text(json.dumps(status) + "\n")


# Reports

def stat_cells(path):
    """Standard cells and macros of a flat synthesis."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    cells = macros = 0
    found = False
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) >= 2 and fields[0].isdigit():
            if STANDARD_CELL.search(fields[-1]):
                cells += int(fields[0])
                found = True
            elif MACRO.match(fields[-1]):
                macros += int(fields[0])
    if not found:
        raise ReportError(f"no standard cells in {path}")
    return cells, macros


def module_cells(path):
    """Standard cells and buffers of each module of a hierarchical synthesis,
    its own only."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    modules = {}
    current = None
    for line in path.read_text().splitlines():
        match = re.match(r"^=== (\S+) ===$", line.strip())
        if match:
            current = match.group(1)
            modules.setdefault(current, [0, 0])
            continue
        fields = line.split()
        if current and len(fields) >= 2 and fields[0].isdigit() and STANDARD_CELL.search(fields[-1]):
            modules[current][0] += int(fields[0])
            if fields[-1].startswith("BUF"):
                modules[current][1] += int(fields[0])
        if line.startswith("=== design hierarchy ==="):
            break
    modules.pop("design", None)
    if not modules:
        raise ReportError(f"no module tables in {path}")
    return modules


def read_check(path):
    """Sections of the check that pnr_check.tcl writes after the final report."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    sections = {}
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "section":
            current = " ".join(fields[1:])
            sections[current] = {}
        elif current is None or current == "end" or len(fields) != 2:
            raise ReportError(f"{path}:{number}: cannot parse")
        else:
            sections[current][fields[0]] = fields[1]
    expected = {"design": ("clock_period", "cells", "macros", "unrouted_nets")}
    for corner in CORNERS:
        expected[f"corner {corner}"] = ("setup_slack", "setup_violations", "hold_slack",
                                        "hold_violations")
    for section, keys in expected.items():
        if section not in sections:
            raise ReportError(f"no {section} section in {path}")
        for key in keys:
            if key not in sections[section]:
                raise ReportError(f"no {key} in the {section} section of {path}")
    if "end" not in sections:
        raise ReportError(f"{path} ends early")
    return sections


def route_drc(logs, reports):
    """Violations left by detailed route, from its metrics, and its report."""
    metrics = logs / "5_2_route.json"
    if not metrics.is_file():
        raise ReportError(f"missing {metrics}")
    values = json.loads(metrics.read_text())
    if "detailedroute__route__drc_errors" not in values:
        raise ReportError(f"no DRC count in {metrics}")
    if not (reports / "5_route_drc.rpt").is_file():
        raise ReportError(f"missing {reports / '5_route_drc.rpt'}")
    return int(values["detailedroute__route__drc_errors"])


def unit_result(unit, pnr_dir):
    """One row of the table and the reasons it fails."""
    work = pnr_dir / unit.folder
    row = {"unit": unit.name, "builds": "+".join(unit.builds) or "-"}
    problems = []
    status_file = work / "pnr_status.json"
    if not status_file.is_file():
        return row, ["not run"]
    status = json.loads(status_file.read_text())
    if status.get("code") is None:
        problems.append("timed out")
    elif status["code"] != 0:
        failed = status["steps"][-1]["step"] if status.get("steps") else "flow"
        problems.append(f"{failed} exit {status['code']}")
    if status.get("error"):
        problems.append(status["error"])
    row["seconds"] = status.get("seconds")

    reports, logs, _ = folders(work, unit.module, unit.builds[0] if unit.builds else "large")
    try:
        synth_cells, _ = stat_cells(reports / "synth_stat.txt")
        if synth_cells > CELL_LIMIT:
            problems.append(f"{synth_cells} cells after synthesis, over {CELL_LIMIT}")
    except ReportError as error:
        problems.append(str(error))
    try:
        check = read_check(reports / "6_pnr_check.txt")
        design = check["design"]
        if float(design["clock_period"]) != CLOCK_PERIOD:
            problems.append(f"clock period {design['clock_period']}")
        row["cells"] = int(design["cells"])
        row["macros"] = int(design["macros"])
        row["unrouted"] = int(design["unrouted_nets"])
        if row["unrouted"]:
            problems.append(f"{row['unrouted']} unrouted nets")
        for corner in CORNERS:
            values = check[f"corner {corner}"]
            for kind in ("setup", "hold"):
                slack = values[f"{kind}_slack"]
                violations = int(values[f"{kind}_violations"])
                row[f"{corner} {kind}"] = slack
                if slack != "none" and float(slack) < 0 or violations:
                    problems.append(f"{corner} {kind} {slack} ps, {violations} endpoints")
        row["drc"] = route_drc(logs, reports)
        if row["drc"]:
            problems.append(f"{row['drc']} DRC violations")
    except (ReportError, ValueError, KeyError) as error:
        problems.append(str(error))
    return row, problems


def glue_result(units, build, pnr_dir):
    """Cells of parent modules that lie outside every unit, by module."""
    work = pnr_dir / f"glue_{build}"
    status_file = work / "pnr_status.json"
    if not status_file.is_file():
        raise ReportError(f"the {build} build's parent synthesis was not run")
    status = json.loads(status_file.read_text())
    code = status.get("code")
    if status.get("blackboxes") != sorted({unit.module for unit in units}):
        raise ReportError(f"the {build} build's parent synthesis used another unit list")
    if code != 0:
        raise ReportError(f"the {build} build's parent synthesis "
                          + ("timed out" if code is None else f"failed with exit {code}"))
    reports, _, _ = folders(work, TOP, build)
    modules = module_cells(reports / "synth_stat.txt")
    unit_modules = {unit.module for unit in units}
    return {module: cells for module, cells in modules.items()
            if module.split("$")[0] not in unit_modules}


COLUMNS = ("unit", "builds", "cells", "macros", "WC setup", "WC hold", "BC setup", "BC hold",
           "drc", "unrouted", "result")


def summary(units, chosen, coverage, pnr_dir):
    lines = []
    failed = False
    rows = []
    notes = []
    for unit in chosen:
        row, problems = unit_result(unit, pnr_dir)
        row["result"] = "fail" if problems else "pass"
        failed |= bool(problems)
        rows.append(row)
        notes += [f"{unit.name}: {problem}" for problem in problems]
    widths = {column: max(len(column), *(len(str(row.get(column, "-"))) for row in rows))
              for column in COLUMNS}
    lines.append("  ".join(f"{column:<{widths[column]}}" for column in COLUMNS))
    for row in rows:
        lines.append("  ".join(f"{str(row.get(column, '-')):<{widths[column]}}"
                               for column in COLUMNS))
    lines.append("")
    lines.append("Slack in ps at 1,667 ps. Cells are standard cells after layout, "
                 "without fillers and taps.")

    lines.append("")
    lines.append("Coverage of the hierarchy by the unit list:")
    if coverage.errors:
        failed = True
        lines += [f"  {error}" for error in coverage.errors]
    else:
        lines.append("  every instance below gv_top lies in exactly one unit in both builds")

    lines.append("")
    lines.append("Cells of parents outside every unit:")
    for build in BUILDS:
        try:
            glue = glue_result(units, build, pnr_dir)
        except ReportError as error:
            failed = True
            lines.append(f"  {error}")
            continue
        for module, (cells, buffers) in sorted(glue.items()):
            lines.append(f"  {build}: {module.split('$')[0]} ({coverage.describe(module)}) "
                         f"{cells} cells, {buffers} of them buffers")
            if cells:
                failed = True

    if notes:
        lines.append("")
        lines.append("Failures:")
        lines += [f"  {note}" for note in notes]
    lines.append("")
    lines.append("pnr: " + ("FAIL" if failed else "PASS"))
    return "\n".join(lines), failed


def select(units, names):
    if not names:
        return units
    chosen = [unit for unit in units if unit.module in names or unit.folder in names
              or unit.name in names]
    unknown = [name for name in names if not any(
        name in (unit.module, unit.folder, unit.name) for unit in units)]
    if unknown:
        raise ReportError(f"not in the unit list: {' '.join(unknown)}")
    return chosen


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=("run", "report", "check"))
    parser.add_argument("--pnr-dir", type=Path, required=True)
    parser.add_argument("--units", default="", help="unit names or modules, all by default")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cores", type=int, default=4)
    parser.add_argument("--memory", type=float, default=20.0, help="GB for layouts at once")
    parser.add_argument("--timeout", type=int, default=6 * 3600, help="seconds a unit")
    args = parser.parse_args()
    args.pnr_dir = args.pnr_dir.resolve()

    try:
        units = read_units(UNITS_FILE)
        args.pnr_dir.mkdir(parents=True, exist_ok=True)
        with tempfile.TemporaryDirectory(dir=args.pnr_dir) as scratch:
            coverage = check_coverage(units, scratch)
        chosen = select(units, args.units.split())
    except ReportError as error:
        print(f"pnr: {error}", file=sys.stderr)
        return 1
    if args.action == "check":
        for error in coverage.errors:
            print(f"pnr: {error}")
        for unit in units:
            print(f"pnr: {unit.name}: {', '.join(unit.paths)}")
        return 1 if coverage.errors else 0

    if args.action == "run":
        if "FLOW_HOME" not in os.environ:
            print("pnr: FLOW_HOME is not set", file=sys.stderr)
            return 1
        runnable = [unit for unit in chosen if unit.builds]
        budget = MemoryBudget(args.memory)
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(glue_synthesis, units, build, args) for build in BUILDS]
            futures += [pool.submit(layout_unit, unit, args, budget) for unit in runnable]
            for future in futures:
                future.result()

    text, failed = summary(units, chosen, coverage, args.pnr_dir)
    print(text)
    if args.action == "run":
        (args.pnr_dir / "pnr_summary.txt").write_text(text + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
