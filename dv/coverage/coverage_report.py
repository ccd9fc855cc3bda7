#!/usr/bin/env python3
"""Line, branch, cover-point and port toggle figures from Verilator coverage files."""

import argparse
import os
import re
import sys
from collections import defaultdict
from pathlib import Path

RTL_FILE = re.compile(r"(?:^|/)(rtl/[^/]+\.v)$")
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*\n\s*cover\s+property", re.MULTILINE)
PORT_START = re.compile(r"^\s*(input|output|inout)\b")
DECLARATION = re.compile(r"^\s*(reg|wire|integer|logic|input|output|inout)\b")
TOGGLE_NAME = re.compile(r"^(\w+)(?:\[\d+\])*:(0->1|1->0)$")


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


def code(text):
    return re.sub(r"//.*", "", text).strip()


def declarations(path):
    """Ports as {line: (name, first)} over every line a port spans, and the
    line spans of the module-level declarations that are not ports."""
    lines = Path(path).read_text().splitlines()
    ports, others = {}, []
    routine = False
    index = 0
    while index < len(lines):
        if re.match(r"^\s*(function|task)\b", lines[index]):
            routine = True
        elif re.match(r"^\s*(endfunction|endtask)\b", lines[index]):
            routine = False
        if not DECLARATION.match(lines[index]):
            index += 1
            continue
        last = index
        while (not code(lines[last]).endswith((",", ";")) and last + 1 < len(lines)
               and not code(lines[last + 1]).startswith(")")):
            last += 1
        text = " ".join(code(line) for line in lines[index:last + 1])
        if PORT_START.match(lines[index]) and not text.endswith(";"):
            name = re.search(r"(\w+)\s*,?$", text).group(1)
            for line in range(index + 1, last + 2):
                ports[line] = (name, index + 1)
        elif not routine and "=" not in text:
            # A declaration with an assignment keeps its coverage, because
            # its conditional operators are branch points
            others.append((index + 1, last + 1))
        index = last + 1
    return ports, others


def write_config(out, sources):
    """Verilator configuration that leaves toggle points on module ports only."""
    text = ["`verilator_config",
            'coverage_off -file "*dv/*"',
            'coverage_off -file "*rtl/checkers/*"']
    for source in sorted(sources):
        spans = []
        for first, last in declarations(source)[1]:
            if spans and first == spans[-1][1] + 1:
                spans[-1][1] = last
            else:
                spans.append([first, last])
        text += [f'coverage_off -file "*{source}" -lines {first}-{last}' for first, last in spans]
    text = "\n".join(text) + "\n"
    # Written only on a change, so builds that depend on it stay current
    out = Path(out)
    if out.exists() and out.read_text() == text:
        return 0
    out.parent.mkdir(parents=True, exist_ok=True)
    temporary = out.with_name(f"{out.name}.{os.getpid()}")
    temporary.write_text(text)
    os.replace(temporary, out)
    return 0


def list_files(path):
    """rtl/*.v files of a .f list, following -f."""
    files = []
    for text in Path(path).read_text().splitlines():
        text = code(text)
        if text.startswith("-f "):
            files += list_files(text[3:].strip())
        elif text.endswith(".v"):
            files.append(text)
    return files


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
            sys.exit(f"{path}:{number}: want <file> <first>[-<last>] <line|branch|toggle,...> <reason>")
        file, lines, kinds, reason = parts
        first, _, last = lines.partition("-")
        exclusions[file].append((int(first), int(last or first), set(kinds.split(",")), reason))
    return exclusions


def excluded(exclusions, file, line, kind):
    for first, last, kinds, reason in exclusions.get(file, ()):
        if first <= line <= last and kind in kinds:
            return reason
    return None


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


class Points:
    """Points of rtl/*.v merged over instances and tests by source position."""

    def __init__(self):
        self.lines = defaultdict(dict)
        self.branches = defaultdict(dict)
        self.toggles = defaultdict(dict)
        self.covers = defaultdict(int)
        self.ports = {}

    def add(self, path, keep=None):
        for fields, count in read_points(path):
            page = fields.get("page", "")
            if page.startswith("v_user"):
                if keep is None:
                    self.covers[fields.get("o", "")] += count
                continue
            match = RTL_FILE.search(fields.get("f", ""))
            if not match:
                continue
            file = match.group(1)
            if page.startswith("v_line"):
                for line in span_lines(fields):
                    self.merge("lines", file, line, count, keep)
            elif page.startswith("v_branch"):
                point = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
                self.merge("branches", file, point, count, keep)
            elif page.startswith("v_toggle"):
                port = self.port_lines(file).get(int(fields["l"]))
                name = TOGGLE_NAME.match(fields.get("o", ""))
                if port and name and name.group(1) == port[0]:
                    self.merge("toggles", file, (port[1], port[0], fields["o"]), count, keep)

    def port_lines(self, file):
        if file not in self.ports:
            self.ports[file] = declarations(file)[0]
        return self.ports[file]

    def merge(self, kind, file, point, count, keep):
        # Unit data only adds hits to points the build's own top has
        if keep is not None and point not in getattr(keep, kind).get(file, {}):
            return
        table = getattr(self, kind)[file]
        table[point] = table.get(point, False) or count > 0

    def files(self):
        return sorted(set(self.lines) | set(self.branches) | set(self.toggles))


def line_report(name, points, exclusions, uncovered):
    """Per-file table of lines and branches; returns (line %, branch %)."""
    files = points.files()
    width = max([len(f) for f in files] + [5])
    print(f"\n{name}: lines and branches")
    print(f"{'file':<{width}}  {'lines':>13} {'%':>6}  {'branches':>13} {'%':>6}")
    total = [0, 0, 0, 0]
    for file in files:
        lines = {line: hit for line, hit in points.lines[file].items()
                 if not excluded(exclusions, file, line, "line")}
        branches = {point: hit for point, hit in points.branches[file].items()
                    if not excluded(exclusions, file, point[0], "branch")}
        counts = [sum(lines.values()), len(lines), sum(branches.values()), len(branches)]
        total = [a + b for a, b in zip(total, counts)]
        print(f"{file:<{width}}  {counts[0]:>6}/{counts[1]:<6} {percent(counts[0], counts[1]):>6.1f}"
              f"  {counts[2]:>6}/{counts[3]:<6} {percent(counts[2], counts[3]):>6.1f}")
        missed = [line for line, hit in lines.items() if not hit]
        if missed:
            uncovered.append(f"{name} {file} lines {ranges(missed)}")
        for line, column, kind in sorted(point for point, hit in branches.items() if not hit):
            uncovered.append(f"{name} {file}:{line}:{column} branch {kind}")
    print(f"{'total':<{width}}  {total[0]:>6}/{total[1]:<6} {percent(total[0], total[1]):>6.1f}"
          f"  {total[2]:>6}/{total[3]:<6} {percent(total[2], total[3]):>6.1f}")
    return percent(total[0], total[1]), percent(total[2], total[3])


def toggle_report(name, points, exclusions, failed):
    """Ports toggled both ways on every bit; returns the ports never toggled."""
    full = partly = 0
    never = []
    for file in points.files():
        ports = defaultdict(list)
        for (line, port, _), hit in points.toggles[file].items():
            ports[(line, port)].append(hit)
        declared = {(first, port) for port, first in points.port_lines(file).values()}
        for line, port in sorted(declared - set(ports)):
            failed.append(f"{name}: {file}:{line} {port} has no toggle points")
        for (line, port), hits in sorted(ports.items()):
            if all(hits):
                full += 1
            elif any(hits):
                partly += 1
            else:
                never.append((file, line, port, excluded(exclusions, file, line, "toggle")))
    total = full + partly + len(never)
    print(f"\n{name}: ports toggled, every bit both ways {full} of {total} ({percent(full, total):.1f} %),"
          f" some bits {partly}, never {len(never)}")
    for file, line, port, reason in never:
        print(f"  {file}:{line} {port}: {reason or 'no reason given'}")
    return total, never


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--config", nargs="+", metavar=("OUT", "SOURCE"),
                        help="write the Verilator configuration for port toggles of these sources")
    parser.add_argument("--unit", help="merged coverage.dat of the unit tests")
    parser.add_argument("--build", nargs=3, action="append", default=[],
                        metavar=("NAME", "LIST", "DATA"),
                        help="a build's file list and the merged coverage.dat of its top tests")
    parser.add_argument("--exclusions")
    parser.add_argument("--cover-source", action="append", default=[],
                        help="SystemVerilog file whose labelled cover properties the run must hit")
    parser.add_argument("--line-min", type=float, default=90.0)
    parser.add_argument("--branch-min", type=float, default=90.0)
    parser.add_argument("--uncovered", help="write the uncovered lines and branches here")
    args = parser.parse_args()
    if args.config:
        return write_config(args.config[0], args.config[1:])
    if not (args.unit and args.build and args.exclusions and args.cover_source):
        parser.error("a report needs --unit, --build, --exclusions and --cover-source")

    exclusions = read_exclusions(args.exclusions)
    reasons = {(file, first) for file, entries in exclusions.items()
               for first, _, kinds, _ in entries if "toggle" in kinds}
    failed = []
    uncovered = []
    covers = defaultdict(int)
    seen = set()
    unused = set()
    expected = []
    for source in args.cover_source:
        expected += COVER_LABEL.findall(Path(source).read_text())

    # Each build counts the points its reduced top elaborates, hit by its top
    # tests or by any unit test
    for name, file_list, data in args.build:
        points = Points()
        points.add(data)
        points.add(args.unit, keep=points)
        for label, count in points.covers.items():
            covers[label] += count
        listed = set(list_files(file_list))
        present = set(points.files())
        seen |= present
        unused |= listed - present
        for file in sorted(present - listed):
            failed.append(f"{name}: {file} has points but is not in {file_list}")
        line_total, branch_total = line_report(name, points, exclusions, uncovered)
        if line_total < args.line_min:
            failed.append(f"{name}: lines {line_total:.1f} % below {args.line_min:g} %")
        if branch_total < args.branch_min:
            failed.append(f"{name}: branches {branch_total:.1f} % below {args.branch_min:g} %")
        ports, never = toggle_report(name, points, exclusions, failed)
        reasons -= {(file, line) for file, line, _, _ in never}
        if not ports:
            failed.append(f"{name}: no port toggle points in the data")
        hit = sum(1 for label in expected if points.covers.get(label, 0))
        print(f"\n{name}: cover points hit by its top tests {hit} of {len(expected)}")
        if listed - present:
            print(f"{name}: not elaborated by its top: {' '.join(sorted(listed - present))}")

    # Cover points of the test plan, over every build and unit test
    unit = Points()
    unit.add(args.unit)
    for label, count in unit.covers.items():
        covers[label] += count
    missed = [label for label in expected if covers.get(label, 0) == 0]
    print(f"\ncover points, every build and unit test: {len(expected) - len(missed)} of {len(expected)} hit")
    for label in expected:
        print(f"  {'hit ' if covers.get(label, 0) else 'MISS'} {label:<28} {covers.get(label, 0)}")

    if args.uncovered:
        Path(args.uncovered).write_text("".join(f"{text}\n" for text in uncovered))
        print(f"\nuncovered lines and branches: {args.uncovered}")

    if missed:
        failed.append(f"{len(missed)} cover points never hit")
    if not expected:
        failed.append("no cover points found")
    for file in sorted(unused - seen):
        failed.append(f"{file} is listed but no top elaborates it")
    for file in sorted(set(exclusions) - seen):
        failed.append(f"exclusion names {file}, which has no points")
    for file, line in sorted(reasons):
        failed.append(f"toggle reason for {file}:{line}, which names no port that never toggles")
    for reason in failed:
        print(f"coverage: FAIL {reason}")
    if not failed:
        print("coverage: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
