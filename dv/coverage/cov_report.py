#!/usr/bin/env python3
# ============================================================================
# cov_report.py : RTL line and branch coverage per unit
# ============================================================================

import argparse
import os
import re
import sys


def read_info(path):
    lines = {}
    branches = {}
    name = None
    with open(path) as info:
        for text in info:
            text = text.strip()
            if text.startswith("SF:"):
                name = os.path.normpath(text[3:])
            elif text.startswith("DA:"):
                number, count = text[3:].split(",")[:2]
                key = (name, int(number))
                lines[key] = max(lines.get(key, 0), int(count))
            elif text.startswith("BRDA:"):
                number, block, arm, count = text[5:].split(",")
                key = (name, int(number), block, arm)
                taken = 0 if count == "-" else int(count)
                branches[key] = max(branches.get(key, 0), taken)
    return lines, branches


def read_exclusions(path):
    # one entry a line: file:line or file:first-last, then the reason
    rules = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", text)
            if not match:
                sys.exit(f"{path}:{number}: exclusion without a reason")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            rules.append((os.path.normpath(match.group(1)), first, last))
    return rules


def read_cover_points(path):
    # user cover points, from the merged coverage data
    points = {}
    with open(path, errors="replace") as data:
        for text in data:
            if "v_user" not in text:
                continue
            key, _, count = text.rpartition(" ")
            points[key] = points.get(key, 0) + int(count)
    return points


def excluded(rules, name, number):
    return any(name == file and first <= number <= last for file, first, last in rules)


def unit_of(name):
    parts = name.split(os.sep)
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--top", action="store_true")
    args = parser.parse_args()

    lines, branches = read_info(args.info)
    rules = read_exclusions(args.exclusions)

    # RTL only, testbenches and checkers are not counted
    table = {}
    dropped = 0
    for (name, number), count in lines.items():
        if not name.startswith("rtl" + os.sep):
            continue
        if excluded(rules, name, number):
            dropped += 1
            continue
        entry = table.setdefault(unit_of(name), [0, 0, 0, 0])
        entry[0] += count > 0
        entry[1] += 1
    for (name, number, _, _), count in branches.items():
        if not name.startswith("rtl" + os.sep) or excluded(rules, name, number):
            continue
        entry = table.setdefault(unit_of(name), [0, 0, 0, 0])
        entry[2] += count > 0
        entry[3] += 1

    # a failed top-level run; a failed unit run stops make before the report
    failures = []
    marker = os.path.join(args.runs, "top", "failed")
    if args.top and os.path.exists(marker):
        with open(marker) as text:
            failures.append(f"top: {text.read().strip()} failed")

    print(f"{'Unit':<12} {'Lines':>14} {'%':>7} {'Branches':>14} {'%':>7}  Status")
    below = 0
    total = [0, 0, 0, 0]
    for unit in sorted(table):
        hit_l, all_l, hit_b, all_b = table[unit]
        total = [a + b for a, b in zip(total, table[unit])]
        line_pct = percent(hit_l, all_l)
        branch_pct = percent(hit_b, all_b)
        low = line_pct < args.target or branch_pct < args.target
        below += low
        print(f"{unit:<12} {hit_l:>6} / {all_l:<5} {line_pct:>6.1f} {hit_b:>6} / {all_b:<5}"
              f" {branch_pct:>6.1f}  {'below target' if low else 'ok'}")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    low = line_pct < args.target or branch_pct < args.target
    print(f"{'total':<12} {total[0]:>6} / {total[1]:<5} {line_pct:>6.1f} {total[2]:>6} / {total[3]:<5}"
          f" {branch_pct:>6.1f}  {'below target' if low else 'ok'}")
    print(f"target {args.target:.0f}% of lines and branches, {dropped} lines excluded")
    points = read_cover_points(args.data)
    reached = sum(1 for count in points.values() if count > 0)
    print(f"cover points reached: {reached} of {len(points)}")
    for failure in failures:
        print(failure)
    if low or below or failures or reached < len(points):
        sys.exit(1)


if __name__ == "__main__":
    main()
