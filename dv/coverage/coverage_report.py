#!/usr/bin/env python3
"""Line, branch and cover-point figures from a merged Verilator coverage file."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

RTL_FILE = re.compile(r"(?:^|/)(rtl/[^/]+\.v)$")
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*\n\s*cover\s+property", re.MULTILINE)


def read_points(path):
    """Yield (fields, count) for every record of a coverage.dat file."""
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rstrip("\n").rsplit("' ", 1)
            fields = {}
            for item in key.split("\x01"):
                if "\x02" in item:
                    name, value = item.split("\x02", 1)
                    fields[name] = value
            yield fields, int(count)


def span_lines(fields):
    """Source lines a point stands for, from its S field (for example 12-14,17)."""
    lines = set()
    for part in fields.get("S", fields.get("l", "")).split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    """Exclusions as {file: [(first, last, kinds, reason)]}."""
    exclusions = defaultdict(list)
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 3)
        if len(parts) < 4:
            sys.exit(f"{path}:{number}: want <file> <first>[-<last>] <line|branch|line,branch> <reason>")
        file, lines, kinds, reason = parts
        first, _, last = lines.partition("-")
        exclusions[file].append((int(first), int(last or first), set(kinds.split(",")), reason))
    return exclusions


def excluded(exclusions, file, line, kind):
    return any(first <= line <= last and kind in kinds
               for first, last, kinds, _ in exclusions.get(file, ()))


def ranges(numbers):
    """12,13,14,17 as 12-14,17."""
    out = []
    for number in sorted(numbers):
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in out)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage.dat")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-source", required=True, action="append",
                        help="SystemVerilog file whose labelled cover properties the run must hit")
    parser.add_argument("--line-min", type=float, default=90.0)
    parser.add_argument("--branch-min", type=float, default=90.0)
    parser.add_argument("--uncovered", help="write the uncovered lines and branches here")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)

    # Lines and branches of rtl/*.v, merged over instances by source position
    line_hit = defaultdict(dict)
    branch_hit = defaultdict(dict)
    cover_hits = defaultdict(int)
    for fields, count in read_points(args.data):
        page = fields.get("page", "")
        if page.startswith("v_user"):
            cover_hits[fields.get("o", "")] += count
            continue
        match = RTL_FILE.search(fields.get("f", ""))
        if not match:
            continue
        file = match.group(1)
        if page.startswith("v_line"):
            for line in span_lines(fields):
                if not excluded(exclusions, file, line, "line"):
                    line_hit[file][line] = line_hit[file].get(line, False) or count > 0
        elif page.startswith("v_branch"):
            line = int(fields["l"])
            if not excluded(exclusions, file, line, "branch"):
                point = (line, int(fields.get("n", 0)), fields.get("o", ""))
                branch_hit[file][point] = branch_hit[file].get(point, False) or count > 0

    # Exclusions that name a file the data lacks are stale
    stale = sorted(set(exclusions) - set(line_hit) - set(branch_hit))

    # Per-file table
    files = sorted(set(line_hit) | set(branch_hit))
    width = max([len(f) for f in files] + [5])
    print(f"{'file':<{width}}  {'lines':>13} {'%':>6}  {'branches':>13} {'%':>6}")
    total = [0, 0, 0, 0]
    uncovered = []
    for file in files:
        lines = line_hit[file]
        branches = branch_hit[file]
        counts = [sum(lines.values()), len(lines), sum(branches.values()), len(branches)]
        total = [a + b for a, b in zip(total, counts)]
        print(f"{file:<{width}}  {counts[0]:>6}/{counts[1]:<6} {percent(counts[0], counts[1]):>6.1f}"
              f"  {counts[2]:>6}/{counts[3]:<6} {percent(counts[2], counts[3]):>6.1f}")
        missed_lines = [line for line, hit in lines.items() if not hit]
        missed_branches = sorted((line, column, kind) for (line, column, kind), hit in branches.items()
                                 if not hit)
        if missed_lines:
            uncovered.append(f"{file} lines {ranges(missed_lines)}")
        for line, column, kind in missed_branches:
            uncovered.append(f"{file}:{line}:{column} branch {kind}")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'total':<{width}}  {total[0]:>6}/{total[1]:<6} {line_total:>6.1f}"
          f"  {total[2]:>6}/{total[3]:<6} {branch_total:>6.1f}")

    # Cover points of the test plan
    expected = []
    for source in args.cover_source:
        expected += COVER_LABEL.findall(Path(source).read_text())
    missed = [name for name in expected if cover_hits.get(name, 0) == 0]
    print(f"\ncover points: {len(expected) - len(missed)} of {len(expected)} hit")
    for name in expected:
        print(f"  {'hit ' if cover_hits.get(name, 0) else 'MISS'} {name:<28} {cover_hits.get(name, 0)}")

    if args.uncovered:
        Path(args.uncovered).write_text("".join(f"{text}\n" for text in uncovered))
        print(f"\nuncovered lines and branches: {args.uncovered}")

    failed = []
    if not files:
        failed.append("no rtl/*.v points in the data")
    if line_total < args.line_min:
        failed.append(f"lines {line_total:.1f} % below {args.line_min:g} %")
    if branch_total < args.branch_min:
        failed.append(f"branches {branch_total:.1f} % below {args.branch_min:g} %")
    if missed:
        failed.append(f"{len(missed)} cover points never hit")
    if not expected:
        failed.append("no cover points found")
    for file in stale:
        failed.append(f"exclusion names {file}, which has no points")
    for reason in failed:
        print(f"coverage: FAIL {reason}")
    if not failed:
        print("coverage: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
