#!/usr/bin/env python3
# =============================================================================
# report.py : line, branch and cover-point figures per unit
# =============================================================================
"""Merges Verilator's coverage files and prints figures per unit.

Only the cases whose log shows a pass are counted, and the others are listed
by name. A line or branch point counts as hit when any instance of its module
hit it. Points listed in exclusions.txt (file:line and a reason) are left out.
Exits 1 when the lines or the branches of the whole RTL fall below --min
percent, when a bin of the test plan's covergroups is neither hit nor listed
in unhit_bins.txt with its reason, when an expected case left no log, or when
a case that passed left no coverage file.
"""

import argparse
import collections
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
ENTRY = re.compile(r"^C '(.*)' (\d+)$")


def fields(key):
    out = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            out[name] = value
    return out


def unit_of(path):
    name = pathlib.Path(path).stem
    for prefix in ("hrm_ctx_store", "hrm_desc_store", "hrm_timer_mgr", "hrm_init_tl",
                   "hrm_tgt_tl", "hrm_tx_sched", "hrm_tx_fmt", "hrm_rx_parse", "hrm_ack_gen",
                   "hrm_ack_proc", "hrm_rue", "hrm_regs"):
        if name.startswith(prefix):
            return prefix[4:]
    if name in ("hrm_win_advance", "hrm_rx_class_buf"):
        return "rx_parse"
    if "/rtl/top/" in path:
        return "top"
    return "common"


def load_reasons(name):
    """Entries of a table of one key and its reason a line."""
    entries = {}
    table = ROOT / "dv" / "coverage" / name
    if table.exists():
        for line in table.read_text().splitlines():
            line = line.split("#")[0].strip()
            if not line:
                continue
            parts = line.split(None, 1)
            if len(parts) < 2:
                raise SystemExit(f"{name}: entry without a reason: {line}")
            entries[parts[0]] = parts[1]
    return entries


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--expected", help="file of the case names that must leave a log")
    parser.add_argument("--models", help="folder of the models, for their build times")
    parser.add_argument("--missed", help="file to list every point not hit, as file:line kind")
    parser.add_argument("--sweep", default="", help="sweep cases, run by make test only")
    parser.add_argument("--own-set", default="",
                        help="cases with build parameters of their own, run by make test only")
    parser.add_argument("--test-only", default="",
                        help="cases left to make test for their run time")
    parser.add_argument("--known-fail", default="",
                        help="cases that fail under Verilator alone, run by make test only")
    parser.add_argument("files", nargs="*")
    args = parser.parse_args()

    counted, left_out = select_files(pathlib.Path(args.logs), args.files)
    missing = []
    if args.expected:
        expected = pathlib.Path(args.expected).read_text().split()
        if not expected:
            raise SystemExit(f"{args.expected}: no cases")
        missing = sorted(set(expected) - set(counted) - set(left_out))
    excluded = load_reasons("exclusions.txt")
    unhit_reasons = load_reasons("unhit_bins.txt")
    points = collections.defaultdict(int)
    user = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    for name in counted.values():
        for line in pathlib.Path(name).read_text(errors="replace").splitlines():
            match = ENTRY.match(line)
            if not match:
                if line.startswith("C "):
                    raise SystemExit(f"{name}: unparsed line: {line[:80]}")
                continue
            f = fields(match.group(1))
            count = int(match.group(2))
            path = f.get("f", "")
            kind = f.get("page", "").split("/")[0]
            if kind == "v_covergroup":
                bins[f.get("h", "")] += count
                continue
            if kind == "v_user":
                user[(f.get("page", ""), f.get("o", ""), f.get("h", ""))] += count
                continue
            if "/rtl/" not in path or kind not in ("v_line", "v_branch"):
                continue
            rel = path[path.index("/rtl/") + 1:]
            key = (rel, f.get("l"), f.get("n"), kind)
            points[key] += count

    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = collections.defaultdict(list)
    for (rel, line, _column, kind), count in points.items():
        if f"{rel}:{line}" in excluded:
            continue
        row = table[unit_of(rel)]
        slot = 0 if kind == "v_line" else 2
        row[slot + 1] += 1
        if count:
            row[slot] += 1
        else:
            missed[rel].append((int(line), kind))

    print(f"{'unit':<12} {'lines':>14} {'branches':>14}")
    total = [0, 0, 0, 0]
    for unit in sorted(table):
        row = table[unit]
        total = [a + b for a, b in zip(total, row)]
        print(f"{unit:<12} {pct(row[0], row[1]):>14} {pct(row[2], row[3]):>14}")
    print(f"{'all':<12} {pct(total[0], total[1]):>14} {pct(total[2], total[3]):>14}")

    if args.missed:
        with open(args.missed, "w") as out:
            for rel in sorted(missed):
                for line, kind in sorted(missed[rel]):
                    out.write(f"{rel}:{line} {kind[2:]}\n")

    print("\nlargest uncovered areas (file: points missed)")
    for rel, lines in sorted(missed.items(), key=lambda item: -len(item[1]))[:12]:
        print(f"  {rel}: {len(lines)}")

    hit = sum(1 for count in bins.values() if count)
    print(f"\ntest plan cover bins: {hit} of {len(bins)} hit")
    unexplained = []
    for name, count in sorted(bins.items()):
        if count:
            continue
        if name in unhit_reasons:
            print(f"  not hit: {name} ({unhit_reasons[name]})")
        else:
            print(f"  not hit: {name} (NO REASON)")
            unexplained.append(name)
    for name in sorted(set(unhit_reasons) - {n for n, c in bins.items() if not c}):
        print(f"  listed in unhit_bins.txt but {'hit' if name in bins else 'not sampled'}: {name}")

    hit = sum(1 for count in user.values() if count)
    print(f"\nRTL cover properties: {hit} of {len(user)} hit")
    for key, count in sorted(user.items()):
        if not count:
            print(f"  not hit: {key[1]} {key[0]}")

    print(f"\ncases counted: {len(counted)} of {len(counted) + len(left_out) + len(missing)}")
    for name, reason in sorted(left_out.items()):
        print(f"  not counted: {name} ({reason})")
    for name in missing:
        print(f"  not counted: {name} (no log)")
    for name in args.sweep.split():
        print(f"  not run: top_{name} (parameter sweep, run by make test only)")
    for name in args.own_set.split():
        print(f"  not run: top_{name} (build parameters of its own, run by make test only)")
    for name in args.test_only.split():
        print(f"  not run: top_{name} (run time, dv/coverage/test_only.txt, run by make test only)")
    for name in args.known_fail.split():
        print(f"  not run: {name} (fails under Verilator alone, dv/coverage/known_failures.txt,"
              " run by make test only)")

    if args.models:
        print("\nmodel builds (verilation and C++ compile, seconds)")
        for path in sorted(pathlib.Path(args.models).glob("*/build_time")):
            model, verilate, compile_time = path.read_text().split()
            print(f"  {model:<40} {int(verilate):>6} {int(compile_time):>6}")

    failures = []
    for slot, kind in ((0, "lines"), (2, "branches")):
        if not total[slot + 1]:
            failures.append(f"no {kind} counted")
        elif 100.0 * total[slot] / total[slot + 1] < args.min:
            failures.append(f"{kind} below {args.min:.0f}%")
    if not bins:
        failures.append("no covergroup bins sampled")
    if unexplained:
        failures.append(f"{len(unexplained)} cover bins not hit and not listed")
    if missing:
        failures.append(f"{len(missing)} cases without a log")
    no_file = [name for name, reason in left_out.items() if reason != "failed"]
    if no_file:
        failures.append(f"{len(no_file)} cases without their coverage file or log")
    print()
    if failures:
        print("COVERAGE FAILED: " + ", ".join(failures))
        return 1
    print(f"COVERAGE PASSED: lines and branches at or above {args.min:.0f}%, "
          "every cover bin hit or listed")
    return 0


def passed(log):
    text = log.read_text(errors="replace")
    return ("\nexit 0\n" in "\n" + text and "TEST PASSED" in text
            and "TEST FAILED" not in text)


def select_files(log_dir, files):
    """Coverage files of the cases that passed, and the reason for the others."""
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise SystemExit(f"no test logs in {log_dir}")
    by_case = {pathlib.Path(name).stem: name for name in files}
    counted = {}
    left_out = {}
    for log in logs:
        case = log.stem
        if not passed(log):
            left_out[case] = "failed"
        elif case not in by_case:
            left_out[case] = "passed without a coverage file"
        else:
            counted[case] = by_case[case]
    for case in by_case:
        if case not in counted and case not in left_out:
            left_out[case] = "coverage file without a log"
    return counted, left_out


def pct(hit, total):
    return f"{hit}/{total} {100.0 * hit / total:5.1f}%" if total else "none"


if __name__ == "__main__":
    sys.exit(main())
