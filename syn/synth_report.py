#!/usr/bin/env python3
"""Cells and slow-corner timing of one synthesis run, from its reports folder."""

import re
import sys
from pathlib import Path

MACRO = re.compile(r"^(fakeram|fakeregfile)")
SEQUENTIAL = re.compile(r"^(DFF|SDF|DHL|DLL|ICG)")
TOTAL = re.compile(r"^\s+(\d+)\s+(?:\S+\s+)?cells$")
CELL = re.compile(r"^\s+(\d+)\s+(?:\S+\s+)?([A-Za-z_]\S*)$")
SUMMARY_KEYS = ("clock_period", "worst_slack", "tns", "violating_endpoints", "macros",
                "repair_buffers", "slew_violations", "capacitance_violations")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def stat_cells(path):
    """Standard cells and macro counts of the top module's flattened table."""
    lines = read_lines(path)

    # The whole design's table follows the last total line. It ends at a blank
    # line, or at the submodule lines of a hierarchical report.
    starts = [index for index, line in enumerate(lines) if TOTAL.match(line)]
    if not starts:
        raise ReportError(f"no cell table in {path}")
    total = int(TOTAL.match(lines[starts[-1]]).group(1))
    cells = {}
    for line in lines[starts[-1] + 1:]:
        match = CELL.match(line)
        if not match or match.group(2) == "submodules":
            break
        cells[match.group(2)] = int(match.group(1))
    if sum(cells.values()) != total:
        raise ReportError(f"cell table of {path} does not add up to {total}")

    macros = {name: count for name, count in cells.items() if MACRO.match(name)}
    flops = sum(count for name, count in cells.items() if SEQUENTIAL.match(name))
    return total - sum(macros.values()), flops, macros


def timing_sections(path):
    """Summary values and unit rows of the timing step's report."""
    sections = {}
    current = None
    for number, line in enumerate(read_lines(path), 1):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "section" and len(fields) == 2:
            current = fields[1]
            sections[current] = []
        elif current is None or current == "end":
            raise ReportError(f"{path}:{number}: line outside a section")
        else:
            sections[current].append((number, fields))
    for name in ("summary", "units", "end"):
        if name not in sections:
            raise ReportError(f"no {name} section in {path}")

    summary = {}
    for number, fields in sections["summary"]:
        if len(fields) != 2:
            raise ReportError(f"{path}:{number}: cannot parse summary line")
        summary[fields[0]] = float(fields[1])
    for key in SUMMARY_KEYS:
        if key not in summary:
            raise ReportError(f"no {key} in the summary of {path}")

    units = []
    for number, fields in sections["units"]:
        if len(fields) != 4:
            raise ReportError(f"{path}:{number}: cannot parse unit line")
        name, cells, slack, violations = fields
        units.append((name, int(cells), None if slack == "-" else float(slack), int(violations)))
    if not units:
        raise ReportError(f"empty units section in {path}")
    return summary, units


def worst_paths(path):
    lines = read_lines(path)
    if not any(line.strip().startswith("Endpoint") for line in lines):
        raise ReportError(f"no endpoint table in {path}")
    return lines


def main(reports):
    reports = Path(reports)
    try:
        cells, flops, macros = stat_cells(reports / "synth_stat.txt")
        summary, units = timing_sections(reports / "synth_timing.txt")
        paths = worst_paths(reports / "synth_paths.txt")
    except (ReportError, ValueError) as error:
        print(f"synth: {error}")
        return 1

    # Both counts come from the same netlist, so they must agree
    unit_total = sum(unit[1] for unit in units)
    if unit_total != cells:
        print(f"synth: units add up to {unit_total} cells, the stat report has {cells}")
        return 1
    unit_violations = sum(unit[3] for unit in units)
    if unit_violations != int(summary["violating_endpoints"]):
        print(f"synth: units have {unit_violations} violating endpoints, "
              f"the timer counts {int(summary['violating_endpoints'])}")
        return 1
    if int(summary["macros"]) != sum(macros.values()):
        print(f"synth: {int(summary['macros'])} macros timed, the stat report has "
              f"{sum(macros.values())}")
        return 1

    print(f"synth: {cells} standard cells without macros, {flops} of them flops and latches")
    for name, count in sorted(macros.items()):
        print(f"synth: {count} x {name}")
    print(f"synth: slow corner at {summary['clock_period']:.0f} ps, "
          f"{int(summary['repair_buffers'])} buffers added by repair_design, "
          f"{int(summary['slew_violations'])} slew and "
          f"{int(summary['capacitance_violations'])} capacitance violations left")
    print(f"synth: worst slack {summary['worst_slack']:.1f} ps, TNS {summary['tns']:.1f} ps, "
          f"{int(summary['violating_endpoints'])} violating endpoints")
    print()

    name_width = max(len("unit"), *(len(unit[0]) for unit in units))
    print(f"{'unit':<{name_width}}  {'cells':>8}  {'worst slack':>11}  {'violating':>9}")
    for name, count, slack, violations in sorted(units, key=lambda unit: -unit[1]):
        slack_text = "-" if slack is None else f"{slack:.1f}"
        print(f"{name:<{name_width}}  {count:>8}  {slack_text:>11}  {violations:>9}")
    print()

    print("\n".join(paths))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
