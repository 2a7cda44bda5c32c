#!/usr/bin/env python3
# =============================================================================
# coverage_report.py: line, branch and cover point summary
# =============================================================================
"""Reads a merged lcov trace file and prints the line and branch coverage of
the RTL by unit and in total, less the exclusions, and the count of every
cover point of the harness.

Exit status: 0 when the total of lines and of branches reaches the target,
2 when either is below it, and 1 when the input can't be read in full."""

import argparse
import fnmatch
import glob
import re
import sys
from collections import OrderedDict
from pathlib import Path

COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b")

# The trace file lists every point of a line that holds several as a branch,
# the blocks of an unrolled loop too. A branch here is an arm of an if, case
# or conditional operator, and the copies of one arm on one line, which loops
# and generate blocks unroll, count as one.
NOT_BRANCHES = ("block",)


class InputError(Exception):
    pass


# -----------------------------------------------------------------------------
# Trace file
# -----------------------------------------------------------------------------
def read_info(path):
    """Per source file: {line: count} and {(line, arm): count} of branches."""
    files = OrderedDict()
    current = None
    with open(path, encoding="utf-8") as info:
        for number, raw in enumerate(info, 1):
            line = raw.rstrip("\n")
            if line == "end_of_record":
                current = None
                continue
            if not line:
                continue
            key, _, value = line.partition(":")
            if key == "SF":
                current = files.setdefault(value, {"lines": {}, "branches": {}})
            elif key in ("TN", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH"):
                continue
            elif current is None:
                raise InputError(f"{path}:{number}: {key} outside a source file")
            elif key == "DA":
                fields = value.split(",")
                current["lines"][int(fields[0])] = current["lines"].get(int(fields[0]), 0) + int(fields[1])
            elif key == "BRDA":
                fields = value.split(",", 3)
                if len(fields) != 4:
                    raise InputError(f"{path}:{number}: unparsed branch line")
                count = 0 if fields[3] == "-" else int(fields[3])
                if fields[2] in NOT_BRANCHES:
                    continue
                key = (int(fields[0]), fields[2])
                current["branches"][key] = current["branches"].get(key, 0) + count
            else:
                raise InputError(f"{path}:{number}: unparsed line")
    return files


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    """Rows of (pattern, first, last, reason, row number, off); first and last
    are None for a whole file. A pattern is a path glob or a module name. A
    row with "off" names files that the build gives no counters at all, and
    its pattern must be a path glob."""
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, raw in enumerate(table, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3 or not fields[2].strip():
                raise InputError(f"{path}:{number}: an exclusion needs a pattern, lines and a reason")
            pattern, lines, reason = fields
            off = lines == "off"
            if off and "/" not in pattern:
                raise InputError(f"{path}:{number}: a row built without counters needs a path glob")
            if lines in ("all", "off"):
                first = last = None
            else:
                match = re.fullmatch(r"(\d+)-(\d+)", lines)
                if not match or int(match.group(1)) > int(match.group(2)):
                    raise InputError(f"{path}:{number}: lines must be 'all', 'off' or FIRST-LAST")
                first, last = int(match.group(1)), int(match.group(2))
            rows.append((pattern, first, last, reason, number, off))
    return rows


def matches(pattern, source):
    if "/" in pattern or "*" in pattern:
        return fnmatch.fnmatchcase(source, pattern)
    return Path(source).stem == pattern


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}%" if total else "     -"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--info", required=True)
    parser.add_argument("--root", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--points", required=True, nargs="+")
    parser.add_argument("--target", required=True, type=float)
    parser.add_argument("--runs", required=True, type=int)
    options = parser.parse_args()

    try:
        files = read_info(options.info)
        exclusions = read_exclusions(options.exclude)
    except (OSError, ValueError, InputError) as error:
        print(f"coverage: {error}")
        return 1

    root = options.root.rstrip("/") + "/"
    sources = {name: data for name, data in files.items() if name.startswith(root)}
    if not sources:
        print(f"coverage: no counts of a source under {root}")
        return 1

    # Files built without counters must exist and must have no counts, so
    # that a row that no longer applies, or a build that counted them after
    # all, fails the report
    built_off = [row for row in exclusions if row[5]]
    exclusions = [row for row in exclusions if not row[5]]
    off_files = {}
    failed = False
    for row in built_off:
        off_files[row[4]] = sorted(glob.glob(row[0]))
        if not off_files[row[4]]:
            print(f"coverage: exclusion {row[0]} off (line {row[4]}) matches no file")
            failed = True
        counted = sorted(name for name in files if matches(row[0], name))
        if counted:
            print(f"coverage: exclusion {row[0]} off (line {row[4]}) is built without counters, "
                  f"but {len(counted)} of its files have counts, such as {counted[0]}")
            failed = True
    if failed:
        return 1

    # Exclusions
    used = {row[4]: [0, 0] for row in exclusions}
    units = OrderedDict()
    for source in sorted(sources):
        data = sources[source]
        unit = source[len(root):].split("/")[0]
        counts = units.setdefault(unit, [0, 0, 0, 0])
        for line, count in data["lines"].items():
            row = next((r for r in exclusions if matches(r[0], source)
                        and (r[1] is None or r[1] <= line <= r[2])), None)
            if row:
                used[row[4]][0] += 1
                continue
            counts[0] += count > 0
            counts[1] += 1
        for (line, _name), count in data["branches"].items():
            row = next((r for r in exclusions if matches(r[0], source)
                        and (r[1] is None or r[1] <= line <= r[2])), None)
            if row:
                used[row[4]][1] += 1
                continue
            counts[2] += count > 0
            counts[3] += 1

    stale = [row for row in exclusions if used[row[4]] == [0, 0]]
    for row in stale:
        print(f"coverage: exclusion {row[0]} {row[1] or 'all'} (line {row[4]}) matches no counted line")
    if stale:
        return 1

    # Lines and branches
    print(f"Line and branch coverage of {root} over {options.runs} runs")
    print()
    print(f"{'Unit':<10} {'Lines':>23}  {'Branches':>23}")
    total = [0, 0, 0, 0]
    for unit, counts in units.items():
        print(f"{unit:<10} {counts[0]:>7} / {counts[1]:<5} {percent(counts[0], counts[1])}  "
              f"{counts[2]:>7} / {counts[3]:<5} {percent(counts[2], counts[3])}")
        total = [a + b for a, b in zip(total, counts)]
    print(f"{'total':<10} {total[0]:>7} / {total[1]:<5} {percent(total[0], total[1])}  "
          f"{total[2]:>7} / {total[3]:<5} {percent(total[2], total[3])}")
    print()

    print("Excluded, with the lines and branches each row takes out")
    for pattern, first, last, reason, number, _off in exclusions:
        lines = "all" if first is None else f"{first}-{last}"
        print(f"  {pattern} {lines}: {used[number][0]} lines, {used[number][1]} branches ({reason})")
    for pattern, _first, _last, reason, number, _off in built_off:
        print(f"  {pattern} off: {len(off_files[number])} files built without counters ({reason})")
    print()

    # Cover points
    missing = []
    unhit = []
    print("Cover points")
    for point_file in options.points:
        data = next((d for name, d in files.items() if name == point_file or name.endswith("/" + point_file)), None)
        with open(point_file, encoding="utf-8") as source:
            for number, text in enumerate(source, 1):
                match = COVER_LABEL.match(text)
                if not match:
                    continue
                label = match.group(1)
                if data is None or number not in data["lines"]:
                    missing.append(label)
                    print(f"  {label:<28} not counted")
                    continue
                count = data["lines"][number]
                if count == 0:
                    unhit.append(label)
                print(f"  {label:<28} {count}")
    print(f"{len(unhit)} cover points not hit{': ' + ', '.join(unhit) if unhit else ''}")
    if missing:
        print(f"coverage: {len(missing)} cover points have no counts: {', '.join(missing)}")
        return 1
    print()

    line_total = 100.0 * total[0] / total[1] if total[1] else 0.0
    branch_total = 100.0 * total[2] / total[3] if total[3] else 0.0
    below = [name for name, value in (("lines", line_total), ("branches", branch_total))
             if value < options.target]
    if below:
        print(f"target of {options.target:g}% missed in {' and '.join(below)}: "
              f"lines {line_total:.1f}%, branches {branch_total:.1f}%")
        return 2
    print(f"target of {options.target:g}% met: lines {line_total:.1f}%, branches {branch_total:.1f}%")
    return 0


if __name__ == "__main__":
    sys.exit(main())
