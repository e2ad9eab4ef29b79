#!/usr/bin/env python3
"""Standard-cell count of a Yosys synth_stat report, macros left out."""

import re
import sys

MACRO = re.compile(r"^(fakeram|fakeregfile)")
TOTAL = re.compile(r"^\s+(\d+)\s+(?:\S+\s+)?cells$")
CELL = re.compile(r"^\s+(\d+)\s+(?:\S+\s+)?([A-Za-z_]\S*)$")


def main(path):
    with open(path) as report:
        lines = report.read().splitlines()

    # The cell table follows the last total line and ends at a blank line
    starts = [index for index, line in enumerate(lines) if TOTAL.match(line)]
    if not starts:
        print(f"synth: no cell table in {path}")
        return 1
    total = int(TOTAL.match(lines[starts[-1]]).group(1))
    cells = {}
    for line in lines[starts[-1] + 1:]:
        match = CELL.match(line)
        if not match:
            break
        cells[match.group(2)] = int(match.group(1))
    if sum(cells.values()) != total:
        print(f"synth: cell table does not add up to {total}")
        return 1

    macros = {name: count for name, count in cells.items() if MACRO.match(name)}
    print(f"synth: {total - sum(macros.values())} standard cells without macros")
    for name, count in sorted(macros.items()):
        print(f"synth: {count} x {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
