#!/usr/bin/env python3
# =============================================================================
# check.py : layout results of one block against the goals
# =============================================================================
"""Usage: check.py RUN_DIR BLOCK

Reads the router's log and signoff.txt of a finished layout and prints one
line for the block. Fails on a goal missed, a report or line missing, or a
line that cannot be read.
"""

import pathlib
import re
import sys

CORNERS = ("WC", "BC")
SIGNOFF = re.compile(r"^signoff (\w+) (\S+)$")
VIOLATIONS = re.compile(r"Number of violations = (\d+)")


def find_one(root, name):
    hits = sorted(root.rglob(name))
    return hits[0] if hits else None


def main():
    run_dir, block = pathlib.Path(sys.argv[1]), sys.argv[2]
    problems = []

    signoff = find_one(run_dir / "reports", "signoff.txt")
    values = {}
    if signoff is None:
        problems.append("no signoff.txt")
    else:
        for line in signoff.read_text().splitlines():
            if not line.strip():
                continue
            match = SIGNOFF.match(line)
            if not match:
                problems.append(f"unparsed line in signoff.txt: {line[:60]}")
                continue
            try:
                values[match.group(1)] = float(match.group(2))
            except ValueError:
                problems.append(f"unparsed value in signoff.txt: {line[:60]}")

    route_log = find_one(run_dir / "logs", "5_2_route.log")
    violations = None
    if route_log is None:
        problems.append("no router log")
    else:
        counts = VIOLATIONS.findall(route_log.read_text(errors="replace"))
        if not counts:
            problems.append("router log holds no violation count")
        else:
            violations = int(counts[-1])

    figures = []
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            key = f"{kind}_{corner}"
            if key not in values:
                problems.append(f"no {kind} slack at {corner}")
                continue
            figures.append(f"{kind} {corner} {values[key]:+.1f} ps")
            if values[key] < 0:
                problems.append(f"negative {kind} slack at {corner}")
    for key in ("signal_nets", "unrouted_nets"):
        if key not in values:
            problems.append(f"no {key.replace('_', ' ')}")
    if values.get("unrouted_nets", 0) > 0:
        problems.append(f"{values['unrouted_nets']:.0f} nets unrouted")
    if violations is not None:
        figures.append(f"DRC {violations}")
        if violations > 0:
            problems.append(f"{violations} router DRC violations")

    # Synthesized cells from the summary line of the synthesis step
    synth_log = run_dir / "synth.txt"
    if synth_log.is_file():
        for line in synth_log.read_text(errors="replace").splitlines():
            fields = line.split()
            if len(fields) > 2 and fields[0].endswith(f"-{block}") and fields[2].isdigit():
                figures.insert(0, f"{int(fields[2]):,} cells")

    status = "met" if not problems else "MISSED"
    print(f"{block:<12} {status:<7} {', '.join(figures)}")
    commit = run_dir / "commit.txt"
    if commit.is_file():
        print(f"{'':<12} RTL of {' '.join(commit.read_text().split())}")
    for problem in problems:
        print(f"{'':<12} {problem}")
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
