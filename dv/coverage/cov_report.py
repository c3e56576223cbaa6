#!/usr/bin/env python3
# ============================================================================
# cov_report.py : RTL line, branch and cover-point coverage
# ============================================================================

import argparse
import glob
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
    # user cover points of one coverage file, by the label of the cover
    points = {}
    with open(path, errors="replace") as data:
        for text in data:
            if "v_user" not in text:
                continue
            key, _, count = text.rstrip().rpartition(" ")
            fields = dict(field.split("\x02", 1) for field in key.split("\x01") if "\x02" in field)
            label = fields.get("o") or fields.get("h", key)
            points[label] = points.get(label, 0) + int(count)
    return points


def read_checker_labels(folder):
    # every cover of the bound checkers, so that one left out of a build fails
    labels = set()
    pattern = re.compile(r"^\s*(c_\w+)\s*:\s*(?:\n\s*)?cover\b", re.M)
    for path in sorted(glob.glob(os.path.join(folder, "*.sv"))):
        with open(path) as source:
            labels.update(pattern.findall(source.read()))
    return labels


def read_known(path):
    # cover points listed as "cover <label><TAB>not reached<TAB>reason"
    known = {}
    with open(path) as table:
        for text in table:
            if text.startswith("cover "):
                fields = text[6:].rstrip("\n").split("\t", 2)
                if len(fields) < 3 or fields[1] != "not reached" or not fields[2].strip():
                    sys.exit(f"{path}: cover point {fields[0]} not listed with the outcome not reached and a reason")
                known[fields[0].strip()] = fields[2].strip()
    return known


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
    parser.add_argument("--known", required=True)
    parser.add_argument("--checkers", required=True)
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--top", required=True)
    args = parser.parse_args()

    lines, branches = read_info(args.info)
    rules = read_exclusions(args.exclusions)
    failures = []

    # ------------------------------------------------------------------------
    # Lines and branches of the RTL, testbenches and checkers not counted
    # ------------------------------------------------------------------------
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
    if low or below:
        failures.append("line or branch coverage below target")

    # excluded lines that a run reached, candidates to retire
    for file, first, last in rules:
        reached = sum(1 for (name, number), count in lines.items()
                      if name == file and first <= number <= last and count > 0)
        listed = sum(1 for (name, number) in lines if name == file and first <= number <= last)
        print(f"exclusion {file}:{first}-{last}: {reached} of {listed} lines reached")

    # ------------------------------------------------------------------------
    # Cover points, with the runs that reached each
    # ------------------------------------------------------------------------
    runs = {}
    for path in args.units:
        runs[os.path.basename(os.path.dirname(path))] = read_cover_points(path)
    top_files = sorted(glob.glob(os.path.join(args.top, "*.dat")))
    if not top_files:
        failures.append(f"no top-level coverage files in {args.top}")
    for path in top_files:
        test = os.path.basename(path).split(".")[0]
        for label, count in read_cover_points(path).items():
            runs.setdefault(test, {})
            runs[test][label] = runs[test].get(label, 0) + count

    merged = read_cover_points(args.data)
    known = read_known(args.known)
    labels = sorted(read_checker_labels(args.checkers) | set(merged))
    missed = 0
    print()
    print(f"{'Cover point':<36} {'Hits':>9}  Reached by")
    for label in labels:
        hits = merged.get(label, 0)
        tests = sorted(run for run, points in runs.items() if points.get(label, 0) > 0)
        if hits > 0:
            shown = ", ".join(tests[:3]) + (f" and {len(tests) - 3} more" if len(tests) > 3 else "")
            note = "  (listed as known)" if label in known else ""
            print(f"{label:<36} {hits:>9}  {shown}{note}")
        elif label in known:
            print(f"{label:<36} {hits:>9}  KNOWN: {known[label]}")
        else:
            missed += 1
            not_built = "" if label in merged else " (not in any build of this run)"
            print(f"{label:<36} {hits:>9}  NOT REACHED{not_built}")
    reached = sum(1 for label in labels if merged.get(label, 0) > 0)
    listed = sum(1 for label in labels if merged.get(label, 0) == 0 and label in known)
    print(f"cover points reached: {reached} of {len(labels)}, {listed} listed as known, {missed} missed")
    if missed:
        failures.append(f"{missed} cover points not reached")

    for failure in failures:
        print(f"FAIL coverage: {failure}")
    if failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
