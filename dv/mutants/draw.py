#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and their faults
# =============================================================================
"""Draws RTL lines with shuf and picks one fault for each.

Writes the mutant table to stdout. Run once, commit the table, then run
`make mutants`. Later draws only add rows (--first gives the next id).
"""

import argparse
import random
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]

# Fault operators, tried in this order from a position given by the line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" <= ", " > "),
    (" >= ", " < "),
    (" < ", " >= "),
    (" > ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("if (", "if (!"),
    ("(!", "("),
    ("~", ""),
]

SKIP = re.compile(
    r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|input|output|"
    r"logic|wire|reg|genvar|function|endfunction|task|endtask|assert|assume|cover|"
    r"default:|end|begin|else\s*$|\)|\.|\w+\s+u_\w+|always|initial|for\s*\(|case|unique|"
    r"\}|.*\bASSERT|.*\$)")
RESET = re.compile(r"rst_ni|<=\s*('0|'1|\d+'[bdh]\d+|\w+_RESET|[A-Z][A-Z_0-9]*)\s*;")
ASSIGN = re.compile(r"^\s*[\w\[\]\.:\(\)\s{},]+?<=\s")
CONTROL = re.compile(r"\bif\s*\(|\?|==|!=|&&|\|\||valid|ready|state|_q\s*<=.*_d|\b(grant|lock|busy|done)")


def unit_files():
    """RTL files of each unit, taken from the unit testbench file lists."""
    units = {}
    for flist in sorted((ROOT / "dv" / "unit").glob("*/files.f")):
        unit = flist.parent.name
        for line in flist.read_text().splitlines():
            line = line.strip()
            if line.startswith("${HRM_ROOT}/rtl/units/"):
                path = line.replace("${HRM_ROOT}/", "")
                units.setdefault(path, unit)
    return units


def strip_assign(code):
    """Hides the nonblocking assignment operator from the operators."""
    match = ASSIGN.match(code)
    return code[match.end():] if match else code


def candidates(units):
    control, data = [], []
    for path, unit in sorted(units.items()):
        for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
            code = text.split("//")[0].rstrip()
            if not code.strip() or SKIP.match(code) or RESET.search(code) or "|->" in code:
                continue
            code = strip_assign(code)
            if not any(old in code for old, _ in OPERATORS):
                continue
            row = f"{path}:{number}:{unit}"
            (control if CONTROL.search(code) else data).append(row)
    return control, data


def shuf(rows, count, seed):
    source = ROOT / "build" / "mutants" / f"seed_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    generator = random.Random(seed)
    source.write_bytes(bytes(generator.getrandbits(8) for _ in range(1 << 16)))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(rows) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def fault(code, number):
    start = number % len(OPERATORS)
    for k in range(len(OPERATORS)):
        old, new = OPERATORS[(start + k) % len(OPERATORS)]
        if old in code:
            position = code.index(old)
            return code, code[:position] + new + code[position + len(old):]
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--first", type=int, default=1)
    args = parser.parse_args()

    control, data = candidates(unit_files())
    half = args.count // 2
    drawn = [(r, "control") for r in shuf(control, half, args.seed)]
    drawn += [(r, "data") for r in shuf(data, args.count - half, args.seed + 1)]

    for index, (row, kind) in enumerate(drawn, args.first):
        path, number, unit = row.split(":")
        text = (ROOT / path).read_text().splitlines()[int(number) - 1]
        code = text.split("//")[0].rstrip()
        match = ASSIGN.match(code)
        head, tail = (code[:match.end()], code[match.end():]) if match else ("", code)
        old, new = fault(tail, int(number))
        old, new = head + old, head + new
        print("\t".join([f"M{index:02d}", path, number, kind, unit, old.strip(), new.strip(),
                         f"unit_{unit}"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
