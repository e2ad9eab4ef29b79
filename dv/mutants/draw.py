#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to mutants.md.

Candidate lines are split into control and data logic and drawn with shuf
from a byte stream seeded by --seed, half from each pool. Each drawn line
gets one fault from a fixed operator list.
"""

import argparse
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.md"

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("bitand_to_bitor", r"(?<![&|])&(?![&|=])", "|"),
    ("bitor_to_bitand", r"(?<![&|])\|(?![&|=])", "&"),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>=-])>(?![>=])", ">="),
    ("ge_to_gt", r"(?<!>)>=", ">"),
    ("plus_one_to_zero", r"\+ *1'b1", "+ 1'b0"),
    ("plus_to_minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-])-(?![-:>])", "+"),
    ("const_one_to_zero", r"1'b1", "1'b0"),
    ("const_zero_to_one", r"1'b0", "1'b1"),
    ("fill_zero_to_one", r"'0", "'1"),
    ("drop_not", r"!(?!=)", ""),
    ("negate_if", r"\bif \((.*)\) begin", r"if (!(\1)) begin"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|push|pop|full|empty|state|busy|stall|grant|hit|_en\b|"
    r"_we\b|i_we|i_re|i_en|ptr|count|select|sel\b|\?|==|!=|&&|\|\|"
)
SKIP = re.compile(
    r"^\s*(//|`|module\b|import\b|typedef\b|localparam\b|parameter\b|input\b|output\b|"
    r"inout\b|logic\b|genvar\b|function\b|begin\b|always_ff|always_comb|\)|"
    r"end(case|function|module)?\b\s*(:\s*\w+)?\s*$)"
)
GENERATE = re.compile(r"begin\s*:\s*g_|\bgenerate\b")
ARITHMETIC = {"plus_to_minus", "minus_to_plus", "plus_one_to_zero"}


def candidate_lines(path):
    """Lines of logic outside the assertion section, with an applicable operator."""
    lines = path.read_text().splitlines()
    in_assertions = False
    for number, text in enumerate(lines, start=1):
        if text.strip().startswith("`ifndef SYNTHESIS"):
            in_assertions = True
        elif in_assertions and text.strip().startswith("`endif"):
            in_assertions = False
            continue
        # generate conditions pick a structure, not logic
        if in_assertions or not text.strip() or SKIP.match(text) or GENERATE.search(text):
            continue
        code = text.split("//")[0]
        if any(spots(operator, code) for operator in OPERATORS):
            yield number, text


def spots(operator, code):
    """Places the operator can change; arithmetic inside a part select only alters a width."""
    name, pattern, _ = operator
    return [spot for spot in re.finditer(pattern, code)
            if name not in ARITHMETIC or not inside_brackets(code, spot.start())]


def read_rows():
    rows = []
    for line in TABLE.read_text().splitlines():
        if re.match(r"^\| *M\d+ ", line):
            rows.append(line)
    return rows


def shuf_pick(items, count, seed, tag):
    """Pick count items with shuf, its randomness fixed by seed and tag."""
    if count <= 0 or not items:
        return []
    with tempfile.TemporaryDirectory() as folder:
        listing = Path(folder) / "lines"
        source = Path(folder) / "random"
        listing.write_text("".join(f"{item}\n" for item in items))
        source.write_bytes(random.Random(f"{seed}/{tag}").randbytes(1 << 16))
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
            check=True, capture_output=True, text=True)
    return result.stdout.split("\n")[:-1]


def inside_brackets(code, position):
    """True inside a part select, where a change would only alter a width."""
    return code.count("[", 0, position) > code.count("]", 0, position)


def escape(text):
    return "`" + text.strip().replace("|", "\\|") + "`"


def default_test(unit):
    for name in (unit, unit.removeprefix("gv_")):
        if (REPO / "dv" / "unit" / name).is_dir():
            return f"unit/{name}"
    return ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--units", nargs="+", required=True, help="module names, rtl/<unit>.sv")
    parser.add_argument("--test", action="append", default=[],
                        help="catching test of a unit, unit=dv-relative folder")
    args = parser.parse_args()

    tests = {unit: default_test(unit) for unit in args.units}
    for item in args.test:
        unit, _, folder = item.partition("=")
        tests[unit] = folder

    existing = read_rows()
    taken = set()
    for row in existing:
        cells = [cell.strip() for cell in re.split(r"(?<!\\)\|", row)[1:-1]]
        taken.add((cells[2], cells[3]))

    control, data = [], []
    for unit in args.units:
        path = REPO / "rtl" / f"{unit}.sv"
        if not path.is_file():
            sys.exit(f"draw: no file {path}")
        for number, text in candidate_lines(path):
            if (f"rtl/{unit}.sv", str(number)) in taken:
                continue
            pool = control if CONTROL_WORDS.search(text.split("//")[0]) else data
            pool.append(f"{unit}:{number}")

    control_count = min((args.count + 1) // 2, len(control))
    data_count = min(args.count - control_count, len(data))
    control_count = min(args.count - data_count, len(control))
    drawn = [(item, "control") for item in shuf_pick(control, control_count, args.seed, "control")]
    drawn += [(item, "data") for item in shuf_pick(data, data_count, args.seed, "data")]

    # Ids of removed rows are never reused
    next_id = max((int(re.match(r"^\| *M(\d+) ", row).group(1)) for row in existing), default=0) + 1
    rows = []
    for item, kind in drawn:
        unit, number = item.split(":")
        file = f"rtl/{unit}.sv"
        text = (REPO / file).read_text().splitlines()[int(number) - 1]
        code, _, comment = text.partition("//")
        chooser = random.Random(f"{args.seed}/{item}")
        choices = [operator for operator in OPERATORS if spots(operator, code)]
        operator = chooser.choice(choices)
        spot = chooser.choice(spots(operator, code))
        replacement = operator[2]
        mutated = code[:spot.start()] + spot.expand(replacement) + code[spot.end():]
        new_text = mutated + (("//" + comment) if comment else "")
        rows.append(f"| M{next_id:03d} | {unit} | {file} | {number} | {escape(text)} | "
                    f"{escape(new_text)} | {kind} | {tests[unit]} | not run | |")
        next_id += 1

    # New rows go right after the last row of the table, ahead of the notes below it
    lines = TABLE.read_text().split("\n")
    last = max(index for index, line in enumerate(lines) if re.match(r"^\| *M\d+ ", line))
    TABLE.write_text("\n".join(lines[:last + 1] + rows + lines[last + 1:]))
    print(f"draw: {len(rows)} rows appended ({control_count} control, {data_count} data)")
    if any(not tests[unit] for unit in args.units):
        print("draw: some rows have no catching test, fill the test column before a run")
    return 0


if __name__ == "__main__":
    sys.exit(main())
