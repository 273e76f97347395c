#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from merged Verilator coverage files."""

import argparse
import collections
import fnmatch
import os
import re
import sys

POINT_RE = re.compile(r"^C '(.*)' (\d+)\s*$")
RANGE_RE = re.compile(r'^(\d+)(?:-(\d+))?\s+"(.+)"$')

# Verilator gives an arm of an if, case or ?: the type line or branch depending on how its
# lines fall, so branches are told by the point's comment rather than its type
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


class ReportError(Exception):
    pass


def read_points(path):
    """Coverage points of one .dat file as (fields, count) pairs."""
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        raise ReportError(f"{path}: missing or empty")
    points = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = POINT_RE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: line not understood")
            fields = {}
            for part in match.group(1).split("\x01")[1:]:
                key, _, value = part.partition("\x02")
                fields[key] = value
            if not {"f", "l", "t"} <= fields.keys():
                raise ReportError(f"{path}:{number}: point without file, line or type")
            points.append((fields, int(match.group(2))))
    return points


def source_lines(fields):
    """Lines a point stands for, as verilator_coverage counts them for lcov."""
    spans = fields.get("S")
    if not spans:
        return {int(fields["l"])}
    lines = set()
    for span in spans.split(","):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


class Coverage:
    """Lines and branches of rtl/, merged over instances."""

    def __init__(self, points, root, scope=None):
        self.lines = collections.defaultdict(int)
        self.branches = collections.defaultdict(int)
        rtl = os.path.join(root, "rtl") + os.sep
        for fields, count in points:
            path = fields["f"]
            if not path.startswith(rtl) or fields["t"] not in ("line", "branch"):
                continue
            relative = os.path.relpath(path, root)
            if scope and not any(fnmatch.fnmatch(relative, pattern) for pattern in scope):
                continue
            kind = fields.get("o", "")
            if kind != "block" and kind not in BRANCH_KINDS:
                raise ReportError(f"{relative}:{fields['l']}: unknown kind of point '{kind}'")
            for line in source_lines(fields):
                key = (relative, line)
                self.lines[key] = max(self.lines[key], count)
            if kind in BRANCH_KINDS:
                key = (relative, int(fields["l"]), fields.get("n", ""), kind)
                self.branches[key] += count

    def files(self):
        return {path for path, _ in self.lines}

    def drop(self, keep):
        """Removes what keep() refuses, returning the number of lines and branches removed."""
        lines = [key for key in self.lines if not keep(key[0], key[1])]
        branches = [key for key in self.branches if not keep(key[0], key[1])]
        for key in lines:
            del self.lines[key]
        for key in branches:
            del self.branches[key]
        return len(lines), len(branches)


def synthesis_regions(path):
    """Line spans of every `ifndef SYNTHESIS block of a file, nested conditionals allowed."""
    regions = []
    depth = 0
    start = None
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            word = line.strip().split()
            if not word:
                continue
            if word[0] in ("`ifdef", "`ifndef"):
                if start is None and word[0] == "`ifndef" and word[1:2] == ["SYNTHESIS"]:
                    start = number
                    depth = 0
                elif start is not None:
                    depth += 1
            elif word[0] == "`endif" and start is not None:
                if depth == 0:
                    regions.append((start, number))
                    start = None
                else:
                    depth -= 1
    if start is not None:
        raise ReportError(f"{path}: `ifndef SYNTHESIS at line {start} is never closed")
    return regions


class Exclusion:
    def __init__(self, pattern, selector, reason, where):
        self.pattern = pattern
        self.selector = selector
        self.reason = reason
        self.where = where
        self.spans = {}
        self.lines = 0
        self.branches = 0

    def resolve(self, root, files):
        matched = [path for path in files if fnmatch.fnmatch(path, self.pattern)]
        if not matched:
            raise ReportError(f"{self.where}: no rtl/ file matches {self.pattern}")
        for path in matched:
            full = os.path.join(root, path)
            if self.selector == "ifndef SYNTHESIS":
                self.spans[path] = synthesis_regions(full)
                continue
            match = RANGE_RE.match(self.selector)
            if not match:
                raise ReportError(f"{self.where}: selector not understood: {self.selector}")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            with open(full, encoding="utf-8") as handle:
                text = handle.read().splitlines()
            if first > len(text) or match.group(3) not in text[first - 1]:
                raise ReportError(f"{self.where}: line {first} of {path} no longer reads "
                                  f"\"{match.group(3)}\"")
            self.spans[path] = [(first, last)]

    def covers(self, path, line):
        return any(first <= line <= last for first, last in self.spans.get(path, ()))


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 3 or not all(fields):
                raise ReportError(f"{path}:{number}: expected PATH | LINES | REASON")
            exclusions.append(Exclusion(*fields, where=f"{path}:{number}"))
    return exclusions


def rtl_files(root):
    files = []
    for folder, _, names in os.walk(os.path.join(root, "rtl")):
        files += [os.path.relpath(os.path.join(folder, name), root)
                  for name in names if name.endswith((".sv", ".svh", ".v"))]
    return sorted(files)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{hit}/{total} ({percent(hit, total):.1f}%)"


def hits(table):
    return sum(1 for count in table.values() if count > 0), len(table)


def spans_text(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def uncovered(coverage):
    missed = collections.defaultdict(lambda: ([], []))
    for (path, line), count in coverage.lines.items():
        if count == 0:
            missed[path][0].append(line)
    for (path, line, column, kind), count in coverage.branches.items():
        if count == 0:
            missed[path][1].append(f"{line}:{column} {kind}")
    text = []
    for path in sorted(missed):
        lines, branches = missed[path]
        text.append(path)
        if lines:
            text.append(f"  lines: {spans_text(lines)}")
        if branches:
            ordered = sorted(branches, key=lambda item: [int(n) for n in item.split()[0].split(":")])
            text.append(f"  branches: {', '.join(ordered)}")
    return text


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--uncovered", help="file for the list of uncovered lines and branches")
    parser.add_argument("--scope", action="append", metavar="PATTERN",
                        help="count only rtl/ files that match, e.g. 'rtl/linklayer/*' (repeatable)")
    parser.add_argument("--by-file", action="store_true", help="also print each file's figures")
    parser.add_argument("builds", nargs="+", metavar="BUILD=FILE",
                        help="merged coverage of each build, the full build first")
    args = parser.parse_args()

    failures = []
    root = os.path.abspath(args.root)
    builds = []
    for item in args.builds:
        name, _, path = item.partition("=")
        if not path:
            raise ReportError(f"expected BUILD=FILE, got {item}")
        builds.append((name, Coverage(read_points(path), root, args.scope)))

    # An exclusion counts only in runs that have data of one of its files, because the router
    # and the link layer are measured apart
    measured = set().union(*(coverage.files() for _, coverage in builds))
    exclusions = []
    for exclusion in read_exclusions(args.exclusions):
        exclusion.resolve(root, rtl_files(root))
        if any(path in measured for path in exclusion.spans):
            exclusions.append(exclusion)

    def keep(path, line):
        return not any(exclusion.covers(path, line) for exclusion in exclusions)

    # Exclusions, counted on the full build
    full_name, full = builds[0]
    for exclusion in exclusions:
        exclusion.lines, exclusion.branches = full.drop(
            lambda path, line, exclusion=exclusion: not exclusion.covers(path, line))
        if exclusion.lines == 0 and exclusion.branches == 0:
            failures.append(f"exclusion at {exclusion.where} removes nothing")
    for _, coverage in builds[1:]:
        coverage.drop(keep)

    # Full build, whole and per unit folder
    line_hit, line_total = hits(full.lines)
    branch_hit, branch_total = hits(full.branches)
    print(f"Build {full_name}: lines {figure(line_hit, line_total)}, "
          f"branches {figure(branch_hit, branch_total)}")
    if line_total == 0 or branch_total == 0:
        failures.append(f"build {full_name} has no rtl/ coverage points")
    for kind, hit, total in (("lines", line_hit, line_total),
                             ("branches", branch_hit, branch_total)):
        if percent(hit, total) < args.threshold:
            failures.append(f"build {full_name}: {kind} {percent(hit, total):.1f}% "
                            f"under {args.threshold:.0f}%")

    units = sorted({path.split(os.sep)[1] for path, _ in full.lines})
    print()
    print(f"{'Unit':<12}{'Lines':>22}{'Branches':>22}")
    for unit in units:
        prefix = os.path.join("rtl", unit) + os.sep
        unit_lines = {k: v for k, v in full.lines.items() if k[0].startswith(prefix)}
        unit_branches = {k: v for k, v in full.branches.items() if k[0].startswith(prefix)}
        print(f"{unit:<12}{figure(*hits(unit_lines)):>22}{figure(*hits(unit_branches)):>22}")

    if args.by_file:
        print()
        print(f"{'File':<40}{'Lines':>22}{'Branches':>22}")
        for path in sorted(full.files()):
            file_lines = {k: v for k, v in full.lines.items() if k[0] == path}
            file_branches = {k: v for k, v in full.branches.items() if k[0] == path}
            low = any(table and percent(*hits(table)) < args.threshold
                      for table in (file_lines, file_branches))
            print(f"{path:<40}{figure(*hits(file_lines)):>22}{figure(*hits(file_branches)):>22}"
                  f"{'  under ' + format(args.threshold, '.0f') + '%' if low else ''}")

    # Reduced builds: only what the full build lacks is their own
    print()
    for name, coverage in builds[1:]:
        own_lines = {k: v for k, v in coverage.lines.items() if k not in full.lines}
        own_branches = {k: v for k, v in coverage.branches.items() if k not in full.branches}
        all_lines = figure(*hits(coverage.lines))
        all_branches = figure(*hits(coverage.branches))
        if not own_lines and not own_branches:
            print(f"Build {name}: no lines or branches of its own "
                  f"(its runs: lines {all_lines}, branches {all_branches})")
            continue
        print(f"Build {name}: own lines {figure(*hits(own_lines))}, "
              f"own branches {figure(*hits(own_branches))} "
              f"(its runs: lines {all_lines}, branches {all_branches})")
        for kind, table in (("lines", own_lines), ("branches", own_branches)):
            if table and percent(*hits(table)) < args.threshold:
                failures.append(f"build {name}: own {kind} {percent(*hits(table)):.1f}% "
                                f"under {args.threshold:.0f}%")
        for key, count in sorted(own_lines.items()):
            if count == 0:
                print(f"  not run: {key[0]} line {key[1]}")

    print()
    print("Exclusions (full build):")
    for exclusion in exclusions:
        print(f"  {exclusion.pattern} {exclusion.selector}: {exclusion.lines} lines, "
              f"{exclusion.branches} branches ({exclusion.reason})")

    missed = uncovered(full)
    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as handle:
            handle.write("\n".join(missed) + "\n")
        print(f"\nUncovered lines and branches of build {full_name}: {args.uncovered}")

    print()
    for failure in failures:
        print(f"FAIL: {failure}")
    print("line and branch coverage " + ("FAILED" if failures else "PASSED"))
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, ValueError) as error:
        print(f"coverage report: {error}", file=sys.stderr)
        print("line and branch coverage FAILED")
        sys.exit(1)
