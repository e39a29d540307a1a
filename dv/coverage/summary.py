#!/usr/bin/env python3

import argparse
import collections
import fnmatch
import os
import re
import sys

LINE_THRESHOLD = 90.0
BRANCH_THRESHOLD = 90.0

# Verilator 5.052 reports some decision arms as line points with these names and
# the others, with every arm of ?:, as branch points. Both count as branches here.
ARM_NAMES = {"if", "elsif", "else", "case"}


class CoverageError(Exception):
    pass


Point = collections.namedtuple("Point", "file line column kind arm lines name")


# READ DATA
def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return frozenset(lines)


def read_data(path, root):
    counts = collections.Counter()
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
            if "f" not in fields or "l" not in fields or "t" not in fields:
                raise CoverageError(f"{path}:{number}: point without file, line or type")
            source = os.path.relpath(os.path.abspath(fields["f"]), root)
            kind = fields["t"]
            if kind == "covergroup":
                name = fields.get("h", "")
            elif kind == "user":
                name = fields.get("o", "")
            else:
                name = ""
            point = Point(source, int(fields["l"]), int(fields.get("n", 0)), kind,
                          fields.get("o", ""), parse_lines(fields.get("S", "")), name)
            # Instances and generate copies of one statement share a point.
            counts[point] += int(match.group(2))
    return counts


# EXCLUSIONS
class Exclusion:
    def __init__(self, where, source, anchor, length, arm, reason, root):
        self.where = where
        self.source = source
        self.arm = arm
        self.reason = reason
        self.used = False
        self.points = 0
        path = os.path.join(root, source)
        if not os.path.isfile(path):
            raise CoverageError(f"{where}: no file {source}")
        if anchor == "*":
            self.lines = None
            return
        with open(path, encoding="utf-8") as text:
            found = [n for n, line in enumerate(text, 1) if anchor in line]
        if len(found) != 1:
            raise CoverageError(f"{where}: '{anchor}' is found on {len(found)} lines of {source}")
        self.lines = range(found[0], found[0] + length)

    def matches_line(self, source, line):
        return source == self.source and (self.lines is None or line in self.lines)

    def matches(self, point):
        if not self.matches_line(point.file, point.line):
            return False
        return self.arm == "*" or fnmatch.fnmatchcase(point.arm, self.arm)


def read_exclusions(path, root):
    exclusions = []
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            where = f"{path}:{number}"
            if len(fields) != 5 or not fields[4]:
                raise CoverageError(f"{where}: expected file | anchor | lines | arm | reason")
            source, anchor, length, arm, reason = fields
            if not length.isdigit() and not (anchor == "*" and length == "*"):
                raise CoverageError(f"{where}: line count '{length}' is not a number")
            count = int(length) if length.isdigit() else 0
            exclusions.append(Exclusion(where, source, anchor, count, arm, reason, root))
    return exclusions


# REPORT
# Verilator counts procedural blocks and the arms of ?:, so a file whose only logic is
# plain continuous assignments has no points.
def has_logic(path):
    with open(path, encoding="utf-8") as text:
        return any(re.match(r"\s*always", line) or re.match(r"\s*assign\b.*\?", line)
                   for line in text)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def share(hit, total):
    return f"{percent(hit, total):6.1f}%" if total else "      -"


def is_rtl(source):
    return source.startswith("rtl/") and not source.startswith("rtl/macros/")


def summarize(counts, exclusions):
    def excluded(point):
        for exclusion in exclusions:
            if exclusion.matches(point):
                exclusion.used = True
                exclusion.points += 1
                return True
        return False

    line_hits = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0, []])
    covers = []
    excluded_points = 0
    excluded_hits = []
    for point, count in counts.items():
        if point.kind in ("user", "covergroup"):
            if not excluded(point):
                covers.append((point, count))
            else:
                excluded_points += 1
            continue
        if not is_rtl(point.file):
            continue
        if excluded(point):
            excluded_points += 1
            if count:
                excluded_hits.append(point)
            continue
        for line in point.lines:
            if not any(e.arm == "*" and e.matches_line(point.file, line) for e in exclusions):
                line_hits[point.file][line] = max(line_hits[point.file].get(line, 0), count)
        if point.kind == "branch" or point.arm in ARM_NAMES:
            entry = branches[point.file]
            entry[1] += 1
            if count:
                entry[0] += 1
            else:
                entry[2].append(point)
    return line_hits, branches, covers, excluded_points, excluded_hits


# Cover points named in the cover point section of the test plan
def planned_covers(path):
    names = set()
    inside = False
    with open(path, encoding="utf-8") as text:
        lines = text.read().splitlines()
    for number, line in enumerate(lines):
        underline = number + 1 < len(lines) and re.fullmatch(r"-{3,}", lines[number + 1])
        if underline:
            inside = line.strip() == "Cover points"
        elif inside:
            names.update(re.findall(r"``(c_\w+)``", line))
    return names


# The product file list names one list per unit, and a file given there directly
# belongs to the top.
def read_units(path, root):
    units = {}
    with open(os.path.join(root, path), encoding="utf-8") as text:
        for entry in text.read().split():
            if entry.endswith(".f"):
                unit = os.path.splitext(os.path.basename(entry))[0]
                with open(os.path.join(root, entry), encoding="utf-8") as listed:
                    for source in listed.read().split():
                        units.setdefault(source, unit)
            elif entry.endswith(".sv"):
                units.setdefault(entry, "top")
    return units


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--merged", required=True, help="data merged by verilator_coverage")
    parser.add_argument("--plan", help="test plan whose cover points must all be hit")
    parser.add_argument("--units", help="product file list whose unit lists group the files")
    parser.add_argument("--detail", action="store_true", help="list every uncovered point")
    parser.add_argument("runs", nargs="*", help="data file every run must have written")
    options = parser.parse_args()
    root = os.path.abspath(options.root)

    passed = failed = 0

    def check(ok, text):
        nonlocal passed, failed
        print(("PASS " if ok else "FAIL ") + text)
        if ok:
            passed += 1
        else:
            failed += 1

    try:
        missing = [run for run in options.runs if not os.path.isfile(run)]
        if not os.path.isfile(options.merged):
            raise CoverageError(f"no merged data {options.merged}")
        counts = read_data(options.merged, root)
        exclusions = read_exclusions(options.exclusions, root)
        planned = planned_covers(options.plan) if options.plan else set()
        units = read_units(options.units, root) if options.units else {}
    except (CoverageError, OSError, UnicodeDecodeError, ValueError) as error:
        print(f"error: {error}")
        print("coverage: 0 passed, 1 failed")
        return 1

    line_hits, branches, covers, excluded_points, excluded_hits = summarize(counts, exclusions)

    # PER FILE
    # The thresholds apply to the total. A file below either of them is marked.
    def row(name, line_hit, line_total, branch_hit, branch_total):
        low = ((line_total and percent(line_hit, line_total) < LINE_THRESHOLD)
               or (branch_total and percent(branch_hit, branch_total) < BRANCH_THRESHOLD))
        print(f"{name:28} {line_hit:5} /{line_total:5} {share(line_hit, line_total)}"
              f" {branch_hit:5} /{branch_total:5} {share(branch_hit, branch_total)}"
              + (f"  below {LINE_THRESHOLD:.0f}%" if low else ""))

    print(f"{'file':28} {'lines':>20} {'branches':>21}")
    total = [0, 0, 0, 0]
    for source in sorted(set(line_hits) | set(branches)):
        lines = line_hits.get(source, {})
        figures = (sum(1 for c in lines.values() if c), len(lines)) + tuple(branches[source][:2])
        total = [a + b for a, b in zip(total, figures)]
        row(source, *figures)
    row("total", *total)
    if units:
        print()
        print(f"{'unit':28} {'lines':>20} {'branches':>21}")
        unit_figures = collections.defaultdict(lambda: [0, 0, 0, 0])
        for source in set(line_hits) | set(branches):
            lines = line_hits.get(source, {})
            figures = (sum(1 for c in lines.values() if c), len(lines)) + tuple(branches[source][:2])
            unit = unit_figures[units.get(source, "other")]
            unit[:] = [a + b for a, b in zip(unit, figures)]
        for unit in sorted(unit_figures):
            row(unit, *unit_figures[unit])
        print()
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"{excluded_points} points excluded by {len(exclusions)} entries")
    for exclusion in exclusions:
        count = f"{exclusion.points} point" + ("" if exclusion.points == 1 else "s")
        print(f"  {exclusion.source}, {count}: {exclusion.reason}")
    rtl_files = sorted(os.path.relpath(os.path.join(root, "rtl", name), root)
                       for name in os.listdir(os.path.join(root, "rtl")) if name.endswith(".sv"))
    without_data = [source for source in rtl_files if source not in line_hits and source not in branches]
    uncounted = [source for source in without_data if has_logic(os.path.join(root, source))]
    structural = [source for source in without_data if source not in uncounted]
    if structural:
        print("files without statements: " + " ".join(structural))
    # An unreachable point that was hit means its exclusion is wrong.
    for point in sorted(excluded_hits):
        print(f"excluded point was hit: {point.file}:{point.line} {point.arm}")

    # UNCOVERED
    print()
    print("uncovered lines and branches")
    for source in sorted(set(line_hits) | set(branches)):
        lines = sorted(n for n, c in line_hits.get(source, {}).items() if not c)
        arms = sorted(branches.get(source, [0, 0, []])[2], key=lambda p: (p.line, p.column))
        if not lines and not arms:
            continue
        print(f"  {source}")
        if lines:
            print("    lines " + compress(lines))
        if options.detail:
            for point in arms:
                print(f"    branch {point.line}:{point.column} {point.arm}")
        elif arms:
            print("    branches at " + compress(sorted({p.line for p in arms})))

    # COVER POINTS
    print()
    print(f"cover points ({len(covers)})")
    if not covers:
        print("  none in the RTL or the testbench")
    for point, count in sorted(covers, key=lambda item: (item[0].file, item[0].line, item[0].name)):
        print(f"  {count:10} {point.file}:{point.line} {point.name}")

    # CHECKS
    print()
    stale = [e.where for e in exclusions if not e.used]
    for where in stale:
        print(f"exclusion {where} matches no point")
    check(not uncounted, "every RTL file with logic counted"
          + ("" if not uncounted else ", no data for " + " ".join(uncounted)))
    check(not missing, f"data from {len(options.runs) - len(missing)} of {len(options.runs)} runs"
          + ("" if not missing else ", missing " + " ".join(os.path.basename(m) for m in missing)))
    check(total[1] > 0 and line_percent >= LINE_THRESHOLD and not stale,
          f"line coverage {line_percent:.1f}% (at least {LINE_THRESHOLD:.0f}%)")
    check(total[3] > 0 and branch_percent >= BRANCH_THRESHOLD and not stale,
          f"branch coverage {branch_percent:.1f}% (at least {BRANCH_THRESHOLD:.0f}%)")
    unhit = [point for point, count in covers if not count]
    check(not unhit, f"cover points hit {len(covers) - len(unhit)} of {len(covers)}")
    if options.plan:
        hit = {point.name.split(".")[-1] for point, count in covers if count}
        missed = sorted(planned - hit)
        check(planned and not missed, f"cover points of the test plan hit {len(planned) - len(missed)}"
              f" of {len(planned)}" + (", not hit " + " ".join(missed) if missed else ""))
    print(f"coverage: {passed} passed, {failed} failed")
    return 1 if failed else 0


def compress(numbers):
    ranges = []
    for number in numbers:
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in ranges)


if __name__ == "__main__":
    sys.exit(main())
