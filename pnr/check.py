#!/usr/bin/env python3
# =============================================================================
# check.py : layout results of one block against the goals
# =============================================================================
"""Usage: check.py RUN_DIR BLOCK

Reads the router's log, signoff.txt and the final SDC of a finished layout
and prints one line for the block. Fails on a goal missed, a report or line
missing, or a line that cannot be read. Slacks include the clock uncertainty
of the SDC, and a final SDC without setup and hold uncertainty fails.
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


PORT_DECL = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);")
PORT_DELAY = re.compile(r"^set_(input|output)_delay\s.*-(min|max)\b.*\[get_ports (?:\{([^}]*)\}|([^\s\]]+))\]")


def port_bits(netlist):
    """Input and output bits of the first module of a netlist."""
    bits = {"input": set(), "output": set()}
    for line in netlist.read_text(errors="replace").splitlines():
        if line.startswith("endmodule"):
            break
        match = PORT_DECL.match(line)
        if not match:
            continue
        kind, high, low, names = match.groups()
        for name in (n.strip() for n in names.split(",")):
            if high is None:
                bits[kind].add(name)
            else:
                step = 1 if int(high) >= int(low) else -1
                for index in range(int(low), int(high) + step, step):
                    bits[kind].add(f"{name}[{index}]")
    return bits


def port_delay_problems(run_dir, clock_port="clk_i"):
    """Ports without both a minimum and a maximum delay in the final SDC."""
    netlist = find_one(run_dir / "results", "6_final.v")
    sdc = find_one(run_dir / "results", "6_final.sdc")
    if netlist is None or sdc is None:
        return None, ["no final netlist or SDC for the port delays"]
    bits = port_bits(netlist)
    bits["input"].discard(clock_port)
    given = {"input": {}, "output": {}}
    for line in sdc.read_text(errors="replace").splitlines():
        match = PORT_DELAY.match(line)
        if match:
            kind, bound, braced, bare = match.groups()
            for name in (braced if braced is not None else bare).split():
                given[kind].setdefault(name, set()).add(bound)
    problems = []
    for kind in ("input", "output"):
        if not bits[kind]:
            problems.append(f"no {kind} ports read from the final netlist")
        missing = sorted(b for b in bits[kind] if given[kind].get(b) != {"min", "max"})
        if missing:
            problems.append(f"{len(missing)} {kind}s without a minimum and a maximum delay,"
                            f" such as {missing[0]}")
    counts = f"{len(bits['input'])} inputs and {len(bits['output'])} outputs"
    return counts, problems


UNCERTAINTY = re.compile(r"^set_clock_uncertainty\b.*-(setup|hold)\s+([-\d.eE+]+)")


def uncertainty_problems(run_dir):
    """Setup and hold uncertainty of the final SDC, which the slacks include."""
    sdc = find_one(run_dir / "results", "6_final.sdc")
    if sdc is None:
        return None, ["no final SDC for the clock uncertainty"]
    found = {}
    for line in sdc.read_text(errors="replace").splitlines():
        match = UNCERTAINTY.match(line)
        if match:
            kind, value = match.group(1), float(match.group(2))
            found[kind] = min(found.get(kind, value), value)
    problems = [f"no {kind} clock uncertainty in the final SDC"
                for kind in ("setup", "hold") if found.get(kind, 0.0) <= 0.0]
    if problems:
        return None, problems
    return f"uncertainty setup {found['setup']:.1f} ps and hold {found['hold']:.1f} ps", []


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
        for kind in ("setup", "hold", "recovery", "removal"):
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

    uncertainty, uncertainty_issues = uncertainty_problems(run_dir)
    problems.extend(uncertainty_issues)
    if uncertainty is not None:
        figures.append(uncertainty)

    ports, port_problems = port_delay_problems(run_dir)
    problems.extend(port_problems)
    if ports is not None and not port_problems:
        figures.append(f"min and max delay on {ports}")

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
