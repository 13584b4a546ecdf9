#!/usr/bin/env python3
# =============================================================================
# apply.py : write one mutant's file with its line changed
# =============================================================================
"""Usage: apply.py ID SOURCE_ROOT OUT_FILE [--rename MODULE]

Reads the row of ID from mutants.tsv, changes its line in the file under
SOURCE_ROOT and writes the result to OUT_FILE. With --rename the module of the
file is given a new name, so the mutant can sit beside the original.

The drawn line is taken while it still holds the old text. Once other edits
have moved it, the one line of the file that holds the text is taken. A text
that is gone or not unique prints LINE_GONE and writes nothing.
"""

import argparse
import pathlib
import re
import sys

TABLE = pathlib.Path(__file__).resolve().parent / "mutants.tsv"


def row_of(mutant):
    for line in TABLE.read_text().splitlines():
        cells = line.split("\t")
        if cells[0] == mutant:
            return cells
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("source_root")
    parser.add_argument("out_file")
    parser.add_argument("--rename")
    args = parser.parse_args()

    row = row_of(args.mutant)
    if row is None or len(row) < 8:
        print("NO_ROW")
        return 2
    path, drawn, old, new = row[1], int(row[2]), row[5], row[6]
    try:
        lines = (pathlib.Path(args.source_root) / path).read_text().split("\n")
    except OSError:
        print("LINE_GONE file missing")
        return 0

    if 0 < drawn <= len(lines) and old in lines[drawn - 1]:
        at = drawn
    else:
        hits = [number for number, text in enumerate(lines, 1) if old in text]
        if len(hits) != 1:
            print(f"LINE_GONE {len(hits)} lines hold the old text")
            return 0
        at = hits[0]
    lines[at - 1] = lines[at - 1].replace(old, new, 1)

    text = "\n".join(lines)
    if args.rename:
        text, count = re.subn(r"^module\s+\w+", f"module {args.rename}", text, count=1,
                              flags=re.M)
        if count != 1:
            print("NO_MODULE")
            return 2
    pathlib.Path(args.out_file).write_text(text)
    print(f"line {at}" + ("" if at == drawn else f" (drawn {drawn})"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
