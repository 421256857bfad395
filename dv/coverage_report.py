#!/usr/bin/env python3
"""Line and branch coverage of the RTL, and the cover points, from a merged Verilator coverage file."""

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict
from dataclasses import dataclass, field

KINDS = ("line", "branch")


@dataclass
class Point:
    kind: str
    line: int
    lines: tuple
    arm: str
    count: int = 0


@dataclass
class Waiver:
    pattern: str
    target: str
    reason: str
    where: str
    used: int = 0

    def covers(self, name: str, source: list, line: int) -> bool:
        if not fnmatch.fnmatch(name, self.pattern):
            return False
        if self.target == "*":
            return True
        if self.target.startswith("function "):
            return any(first <= line <= last
                       for first, last in function_lines(source, self.target.split()[1]))
        return line <= len(source) and self.target in source[line - 1]


@dataclass
class FileResult:
    points: list = field(default_factory=list)
    waived: int = 0


def function_lines(source: list, function: str) -> list:
    """Line spans, from 1, of every definition of the named function."""
    spans = []
    header = re.compile(rf"^\s*function\b.*\b{re.escape(function)}\s*\(")
    first = None
    for number, text in enumerate(source, 1):
        if first is None and header.search(text):
            first = number
        elif first is not None and re.match(r"^\s*endfunction\b", text):
            spans.append((first, number))
            first = None
    return spans


def span(text: str) -> tuple:
    """Lines of a Verilator span such as '22-28,40-41'."""
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return tuple(lines)


def read_points(path: str) -> dict:
    """Sum the points of one source location over every specialization and build."""
    points = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for row in handle:
            if not row.startswith("C '"):
                continue
            key, count = row[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            kind = fields.get("t")
            if kind not in KINDS:
                continue
            line = int(fields["l"])
            location = (fields["f"], kind, line, fields.get("n", ""), fields.get("o", ""))
            if location not in points:
                points[location] = Point(kind, line, span(fields.get("S", str(line))),
                                         fields.get("o", ""))
            points[location].count += int(count)
    return points


def read_cover_points(path: str) -> dict:
    """Counts of the cp_ cover properties, summed over every instance that holds one."""
    counts = defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as handle:
        for row in handle:
            if not row.startswith("C '"):
                continue
            key, count = row[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            name = fields.get("o", "")
            if fields.get("t") == "user" and name.startswith("cp_"):
                counts[name] += int(count)
    return counts


def read_point_list(path: str) -> dict:
    """Expected cover points, each with its exclusion reason or an empty string."""
    points = {}
    with open(path, encoding="utf-8") as handle:
        for number, row in enumerate(handle, 1):
            row = row.strip()
            if not row or row.startswith("#"):
                continue
            name, _, reason = (part.strip() for part in row.partition("|"))
            where = f"{os.path.basename(path)}:{number}"
            if not name.startswith("cp_") or ("|" in row and not reason):
                raise ValueError(f"{where}: expected 'cp_name' or 'cp_name | reason'")
            if name in points:
                raise ValueError(f"{where}: {name} listed twice")
            points[name] = reason
    return points


def check_cover_points(counts: dict, expected: dict) -> tuple:
    """Table rows and problems: a point missing, never hit, or not in the list."""
    rows, problems = [], []
    width = max((len(name) for name in expected), default=10) + 2
    for name, reason in expected.items():
        if name not in counts:
            rows.append(f"{name:<{width}}{'missing':>12}")
            problems.append(f"cover point {name} is not in the coverage file")
        elif reason:
            rows.append(f"{name:<{width}}{counts[name]:>12}  excluded: {reason}")
            if counts[name]:
                problems.append(f"excluded cover point {name} was hit {counts[name]} times")
        else:
            rows.append(f"{name:<{width}}{counts[name]:>12}")
            if not counts[name]:
                problems.append(f"cover point {name} was never hit")
    for name in sorted(set(counts) - set(expected)):
        problems.append(f"cover point {name} is collected but not listed")
    return rows, problems


def read_waivers(path: str) -> list:
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, row in enumerate(handle, 1):
            row = row.strip()
            if not row or row.startswith("#"):
                continue
            parts = [part.strip() for part in row.split("|")]
            where = f"{os.path.basename(path)}:{number}"
            if len(parts) != 3 or not all(parts):
                raise ValueError(f"{where}: expected 'path | target | reason'")
            waivers.append(Waiver(parts[0], parts[1], parts[2], where))
    return waivers


def ranges(numbers) -> str:
    spans = []
    for number in sorted(set(numbers)):
        if spans and number <= spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit: int, total: int) -> float:
    return 100.0 * hit / total if total else 100.0


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("coverage", help="merged coverage.dat")
    parser.add_argument("--root", required=True, help="repository root")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--cover-points", required=True, help="list of expected cp_ points")
    parser.add_argument("--minimum", type=float, default=90.0, help="percent, lines and branches")
    parser.add_argument("--output", help="full report, with the uncovered lines of every file")
    parser.add_argument("--least", type=int, default=6, help="files shown with uncovered lines")
    args = parser.parse_args()

    if not os.path.exists(args.coverage):
        print(f"coverage: FAIL, no merged coverage file {args.coverage}")
        return 1
    try:
        waivers = read_waivers(args.waivers)
        expected_points = read_point_list(args.cover_points)
    except (OSError, ValueError) as error:
        print(f"coverage: FAIL, {error}")
        return 1
    root = os.path.realpath(args.root)

    # Design files only, less the waived points
    files = defaultdict(FileResult)
    sources = {}
    problems = []
    for (path, _, _, _, _), point in sorted(read_points(args.coverage).items()):
        name = os.path.relpath(os.path.realpath(path), root)
        if not fnmatch.fnmatch(name, "rtl/*.sv"):
            continue
        if name not in sources:
            with open(os.path.join(root, name), encoding="utf-8") as handle:
                sources[name] = handle.read().splitlines()
        matches = [w for w in waivers if w.covers(name, sources[name], point.line)]
        if not matches:
            files[name].points.append(point)
            continue
        for waiver in matches:
            waiver.used += 1
        files[name].waived += 1
        if point.count and all(w.target != "*" for w in matches):
            problems.append(f"{matches[0].where}: waived {point.kind} point at "
                            f"{name}:{point.line} was reached {point.count} times")
    for waiver in waivers:
        if not waiver.used:
            problems.append(f"{waiver.where}: waiver matches no coverage point "
                            f"({waiver.pattern} | {waiver.target})")

    # Per-file figures
    totals = {kind: [0, 0] for kind in KINDS}
    rows = []
    for name in sorted(files):
        result = files[name]
        if not result.points:
            continue
        # A source line counts as run only when every block that spans it was run
        line_runs = defaultdict(list)
        for point in result.points:
            if point.kind == "line":
                for number in point.lines:
                    line_runs[number].append(point.count > 0)
        arms = [p.count > 0 for p in result.points if p.kind == "branch"]
        figures = {"line": (sum(1 for runs in line_runs.values() if all(runs)), len(line_runs)),
                   "branch": (sum(arms), len(arms))}
        for kind in KINDS:
            totals[kind][0] += figures[kind][0]
            totals[kind][1] += figures[kind][1]
        rows.append((name, figures, result))

    def cells(figures):
        return "".join(f"{percent(*figures[k]):>9.1f}% {figures[k][0]:>4}/{figures[k][1]:<4}"
                       for k in KINDS)

    width = max((len(name) for name, _, _ in rows), default=10) + 2
    table = [f"{'File':<{width}}{'Lines':>20}{'Branches':>20}{'Waived':>8}"]
    table.append("-" * len(table[0]))
    for name, figures, result in rows:
        table.append(f"{name:<{width}}{cells(figures)}{result.waived:>8}")
    table.append("-" * len(table[0]))
    waived = sum(result.waived for result in files.values())
    table.append(f"{'Total':<{width}}{cells(totals)}{waived:>8}")

    # Uncovered lines, least covered files first
    detail = []
    ordered = sorted(rows, key=lambda row: min(percent(*row[1][k]) for k in KINDS))
    for name, figures, result in ordered:
        missed_lines = [n for p in result.points if p.kind == "line" and not p.count
                        for n in p.lines]
        missed_arms = sorted({(p.line, p.arm) for p in result.points
                              if p.kind == "branch" and not p.count})
        if not missed_lines and not missed_arms:
            continue
        block = [name]
        if missed_lines:
            block.append(f"  lines never run: {ranges(missed_lines)}")
        if missed_arms:
            block.append("  branch arms never taken: "
                         + ", ".join(f"{line} {arm}" for line, arm in missed_arms))
        detail.append(block)

    # Cover points of the test plan
    counts = read_cover_points(args.coverage)
    point_rows, point_problems = check_cover_points(counts, expected_points)
    if not expected_points:
        point_problems.append("the cover point list is empty")
    excluded = sum(1 for reason in expected_points.values() if reason)
    hit = sum(1 for name, reason in expected_points.items() if not reason and counts.get(name))
    width = max((len(name) for name in expected_points), default=10) + 2
    point_table = [f"{'Cover point':<{width}}{'Count':>12}"] + point_rows
    point_summary = (f"cover points: {hit} of {len(expected_points) - excluded} hit, "
                     f"{excluded} excluded")
    problems.extend(point_problems)

    line_figure = percent(*totals["line"])
    branch_figure = percent(*totals["branch"])
    if totals["line"][1] == 0 or totals["branch"][1] == 0:
        problems.append("the merged file holds no RTL line or branch points")
    figures_met = min(line_figure, branch_figure) >= args.minimum
    passed = not problems and figures_met
    summary = (f"coverage: lines {line_figure:.1f}%, branches {branch_figure:.1f}%, "
               f"{'meets' if figures_met else 'FAILS'} the minimum of {args.minimum:g}% each, "
               f"{hit} of {len(expected_points) - excluded} cover points hit, "
               f"{'PASS' if passed else 'FAIL'}")

    print("\n".join(table))
    print()
    print("\n".join(point_table))
    print(point_summary)
    if detail:
        print(f"\nLeast covered files ({len(detail)} with misses, all in "
              f"{args.output or 'the full report'}):")
        print("\n".join(row for block in detail[:args.least] for row in block))
    for problem in problems:
        print(f"coverage: {problem}")
    print(summary)

    if args.output:
        with open(args.output, "w", encoding="utf-8") as handle:
            everything = (table + [""] + point_table + [point_summary, ""]
                          + [row for block in detail for row in block])
            handle.write("\n".join(everything + [""] + problems + [summary]) + "\n")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
