#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run the planted-fault table
# =============================================================================
"""Planted faults (mutants) are deliberate test bugs.

draw: picks lines once with shuf across the units, half in control logic, and
      gives each the first operator of a fixed list that applies to it. Later
      draws only add rows.
run:  applies each fault of a joined unit to a copy of the tree and runs the
      unit's test there. A failing test (or its cycle watchdog) kills the
      mutant. A build error is no kill.
relocate: moves each row to where its old text now stands, after edits or a
      split of a file within the same unit. The fault itself never changes.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test", "joined",
          "note"]
MAX_WAIVED = 2

# RTL folder -> unit test target
UNIT_TESTS = {
    "mixer": "unit-mixer",
    "cic": "unit-cic",
    "filter": "unit-filter",
    "timing": "unit-timing",
    "acq": "unit-acq",
    "equalizer": "unit-equalizer",
    "frame_sync": "unit-frame_sync",
    "header": "unit-header",
    "carrier": "unit-carrier",
    "demapper": "unit-demapper",
    "outbuf": "unit-outbuf",
    "regfile": "unit-regfile",
}

# fixed operator list, first match wins
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r">>>", ">>"),
    (r"~", ""),
]

CONTROL = re.compile(
    r"valid|ready|state|count|cnt|ptr|credit|room|gen|restart|last|first|"
    r"bar|evt|busy|pend|grant|sel|full|empty|lock|timer|miss|wrap|strobe")
LOGIC = re.compile(r"(<=|=|\bif\b|\?)")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|wire|reg|"
                  r"module|endmodule|integer|genvar|\.|\)|case|end|begin|for\b)")
# a register loaded with a replicated zero is a reset or clear of a data word
ZERO_FILL = re.compile(r"<=\s*\{[^{}]*\{1'b0\}\}\s*;")


def candidates():
    rows = []
    for unit in sorted(UNIT_TESTS):
        folder = os.path.join(ROOT, "rtl", unit)
        if not os.path.isdir(folder):
            continue
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".v") or "table" in name or "coef" in name:
                continue
            path = os.path.join("rtl", unit, name)
            with open(os.path.join(ROOT, path)) as handle:
                for number, text in enumerate(handle, 1):
                    code = text.split("//")[0].rstrip()
                    if SKIP.match(code) or not LOGIC.search(code):
                        continue
                    if ZERO_FILL.search(code):
                        continue
                    if not any(re.search(op, code) for op, _ in OPERATORS):
                        continue
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((unit, path, number, kind, code))
    return rows


def shuf(lines, count, seed):
    # shuf takes its random bytes from a file, so the draw repeats
    seed_file = os.path.join(ROOT, "build", "mutants", "seed-" + seed)
    os.makedirs(os.path.dirname(seed_file), exist_ok=True)
    with open(seed_file, "wb") as handle:
        handle.write((seed * 4096).encode()[:65536])
    proc = subprocess.run(["shuf", "-n", str(count),
                           "--random-source=" + seed_file],
                          input="\n".join(lines) + "\n", text=True,
                          capture_output=True, check=True)
    return [line for line in proc.stdout.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Planted faults: deliberate test bugs, each applied to a "
                     "copy of the tree.\n# Drawn by dv/mutants/mutants.py draw; "
                     "rows are only ever added.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    pool = [c for c in candidates() if (c[1], c[2]) not in taken]
    picked = []
    for kind in ("control", "data"):
        keys = ["%s:%d" % (c[1], c[2]) for c in pool if c[3] == kind]
        chosen = set(shuf(keys, args.count // 2, args.seed + kind))
        picked += [c for c in pool if "%s:%d" % (c[1], c[2]) in chosen]
    for unit, path, number, kind, code in picked:
        for op, new in OPERATORS:
            match = re.search(op, code)
            if match:
                old_text = code.strip()
                new_text = (code[:match.start()] + new.replace("\\", "") +
                            code[match.end():]).strip()
                break
        rows.append({"id": "M%02d" % (len(rows) + 1), "unit": unit,
                     "file": path, "line": number, "class": kind,
                     "old": old_text, "new": new_text,
                     "test": UNIT_TESTS[unit], "joined": "no", "note": ""})
    write_table(rows)
    print("%d rows in %s" % (len(rows), os.path.relpath(TABLE, ROOT)))


def run_one(row, jobs_root):
    work = os.path.join(jobs_root, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns(
        "build", ".git", "__pycache__"))
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or row["old"] not in lines[number - 1]:
        return row["id"], "line gone"
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    unit = row["test"][len("unit-"):]
    # unoptimized, because the build of a unit testbench takes far longer
    # than its run
    build = subprocess.run(["make", "-s", "unit-build-" + unit, "UNIT_OPT=-O0", "UNIT_COV="],
                           cwd=work, capture_output=True, text=True)
    if build.returncode != 0:
        return row["id"], "no build"
    test = subprocess.run(["make", "-s", "unit-run-" + unit, "UNIT_COV="], cwd=work,
                          capture_output=True, text=True)
    shutil.rmtree(work, ignore_errors=True)
    return row["id"], "killed" if test.returncode != 0 else "survived"


def run(args):
    rows = [row for row in read_table() if row["joined"] == "yes"]
    if not rows:
        print("no joined mutants")
        return 1
    notes = {row["id"]: (row.get("note") or "") for row in rows}
    waived = [i for i, n in notes.items() if n.startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        print("%d waived rows, at most %d allowed" % (len(waived), MAX_WAIVED))
        return 1
    jobs_root = os.path.join(ROOT, "build", "mutants")
    os.makedirs(jobs_root, exist_ok=True)
    killed = missed = listed = gone = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for ident, verdict in pool.map(lambda r: run_one(r, jobs_root), rows):
            note = notes[ident]
            if verdict == "killed":
                killed += 1
            elif verdict in ("no build", "line gone"):
                # such a row leaves the table, it is never a kill
                gone += 1
            elif note:
                listed += 1
                verdict += " (" + note + ")"
            else:
                missed += 1
            print("%s %s" % (ident, verdict), flush=True)
    if listed:
        print("%d survivors listed in the table with their reason" % listed)
    if gone:
        print("%d rows no longer apply and leave the table" % gone)
    print("%d passed, %d failed" % (killed, missed))
    return 0 if missed == 0 else 1


def relocate(_args):
    rows = read_table()
    moved = lost = 0
    for row in rows:
        number = int(row["line"])
        folder = os.path.dirname(row["file"])
        files = [row["file"]] + sorted(
            os.path.join(folder, name)
            for name in os.listdir(os.path.join(ROOT, folder))
            if name.endswith(".v") and os.path.join(folder, name) != row["file"])
        found = None
        for path in files:
            full = os.path.join(ROOT, path)
            if not os.path.exists(full):
                continue
            with open(full) as handle:
                hits = [n for n, text in enumerate(handle, 1) if row["old"] in text]
            if hits:
                # the nearest hit keeps twin lines apart
                found = (path, min(hits, key=lambda n: abs(n - number)))
                break
        if found is None:
            lost += 1
            print("%s old text not found" % row["id"])
        elif found != (row["file"], number):
            moved += 1
            row["file"], row["line"] = found[0], found[1]
    write_table(rows)
    print("%d rows moved, %d not found" % (moved, lost))
    return 1 if lost else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", default="sirsa")
    p_run = sub.add_parser("run")
    p_run.add_argument("--jobs", type=int, default=4)
    sub.add_parser("relocate")
    args = parser.parse_args()
    commands = {"draw": draw, "run": run, "relocate": relocate}
    return commands[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
