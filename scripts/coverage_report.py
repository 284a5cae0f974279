#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : RTL line, branch and cover-point totals
# =============================================================================
"""Reads merged Verilator coverage and checks it against the plan.

    python3 scripts/coverage_report.py MERGED.dat EXCLUSIONS.tsv REPORT.txt [KNOWN.tsv]

Line and branch points are counted per source line of rtl/, summed over
every instance.  A line or branch listed in the exclusion table, with its
reason, is left out of both counts.  Cover points are the user points of
the RTL and the testbench, and every one must be hit unless it is excluded.
A cover point named in the known table (name, known-issue entry) is still
reported as not hit, but does not fail the check, like a known test.
The exit status is 0 when the file parses and every total meets its goal,
1 on a miss and 2 when the data cannot be read.
"""

import collections
import pathlib
import re
import sys

GOAL = 90.0


def records(path):
    text = pathlib.Path(path).read_bytes().decode("latin-1")
    for match in re.finditer(r"C '([^']*)' (\d+)", text):
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        yield fields, int(match.group(2))


def exclusions(path):
    rules = []
    for line in pathlib.Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if len(parts) < 3 or not parts[2].strip():
            raise ValueError(f"exclusion without a reason: {line!r}")
        target, lines, reason = parts[0], parts[1], parts[2]
        if "-" in lines:
            first, last = (int(v) for v in lines.split("-"))
        elif lines == "*":
            first, last = 0, 1 << 30
        else:
            first = last = int(lines)
        rules.append((target, first, last, reason))
    return rules


def known_points(path):
    known = {}
    for line in pathlib.Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if len(parts) < 2 or not parts[1].strip():
            raise ValueError(f"known cover point without its entry: {line!r}")
        known[parts[0]] = parts[1]
    return known


def excluded(rules, name, line):
    return any(name.endswith(target) and first <= line <= last for target, first, last, _ in rules)


def main():
    if len(sys.argv) not in (4, 5):
        print(__doc__)
        return 2
    data, table, report = sys.argv[1:4]
    try:
        points = list(records(data))
        rules = exclusions(table)
        known = known_points(sys.argv[4]) if len(sys.argv) == 5 else {}
    except (OSError, ValueError) as err:
        print(f"coverage: {err}")
        return 2
    if not points:
        print(f"coverage: no points in {data}")
        return 2

    # Line and branch points per source line, instances summed
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    cover = collections.defaultdict(int)
    for fields, count in points:
        name = fields.get("f", "")
        kind = fields.get("t", "")
        line = int(fields.get("l", "0"))
        if kind == "user":
            key = (fields.get("f", ""), line, fields.get("o", ""))
            if not excluded(rules, name, line):
                cover[key] += count
            continue
        if "/rtl/" not in "/" + name or excluded(rules, name, line):
            continue
        # Statement blocks count as lines, the arms of if, else and case
        # statements and of conditional expressions as branches
        page = fields.get("page", "")
        arm = fields.get("o", "")
        key = (name, line, arm, fields.get("n", ""))
        if page.startswith("v_branch") or (page.startswith("v_line") and arm != "block"):
            branches[key] += count
        elif page.startswith("v_line"):
            lines[(name, line)] += count

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in lines.items():
        per_file[name][0] += 1
        per_file[name][1] += count > 0
    for (name, *_), count in branches.items():
        per_file[name][2] += 1
        per_file[name][3] += count > 0

    def pct(hit, total):
        return 100.0 * hit / total if total else 100.0

    out = [f"{'file':32s} {'lines':>14s} {'branches':>14s}"]
    totals = [0, 0, 0, 0]
    for name in sorted(per_file):
        row = per_file[name]
        totals = [a + b for a, b in zip(totals, row)]
        out.append(f"{pathlib.Path(name).name:32s} {row[1]:6d}/{row[0]:<6d}"
                   f" {row[3]:6d}/{row[2]:<6d} {pct(row[1], row[0]):6.1f}% {pct(row[3], row[2]):6.1f}%")
    line_pct = pct(totals[1], totals[0])
    branch_pct = pct(totals[3], totals[2])
    unhit = sorted(key for key, count in cover.items() if count == 0)
    missed = [key for key in unhit if key[2] not in known]
    out.append(f"{'total':32s} {totals[1]:6d}/{totals[0]:<6d} {totals[3]:6d}/{totals[2]:<6d}"
               f" {line_pct:6.1f}% {branch_pct:6.1f}%")
    out.append(f"cover points: {len(cover) - len(unhit)} of {len(cover)} hit")
    for name, line, point in unhit:
        note = f" (known issue {known[point]})" if point in known else ""
        out.append(f"  not hit: {pathlib.Path(name).name}:{line} {point}{note}")
    out.append(f"exclusions: {len(rules)}")
    pathlib.Path(report).write_text("\n".join(out) + "\n")
    print("\n".join(out))

    if totals[0] == 0 or totals[2] == 0 or not cover:
        print("coverage: no RTL lines, branches or cover points were recorded")
        return 2
    ok = line_pct >= GOAL and branch_pct >= GOAL and not missed
    print(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, goal {GOAL:.0f}%,"
          f" {len(missed)} cover points not hit and {len(unhit) - len(missed)} known:"
          f" {'met' if ok else 'missed'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
