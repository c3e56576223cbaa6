#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run the planted-fault table
# =============================================================================
"""Planted faults (mutants) are deliberate test bugs.

draw: picks lines once with shuf across the units, half in control logic, and
      gives each the first operator of a fixed list that applies to it. Later
      draws only add rows.
run:  applies each joined fault to a copy of the tree and runs the unit's
      test there, longest units first. A failing test (or its cycle watchdog)
      kills the mutant. A build error, a line that is gone or a run past the
      wall-clock limit is no kill and fails the run. A row whose test is
      eqy:<script> is an equivalence proof instead: the script plants the
      fault in its own copy, and eqy must prove that copy equal to the tree.
relocate: moves each row to where its old text now stands, after edits or a
      split of a file within the same unit. The fault itself never changes.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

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

# Start order of the rows, longest build and run of a fault copy first. The
# frame-sync testbench runs for minutes, and the others are ordered by the
# size of the C++ that Verilator writes for them, which sets the build time.
UNIT_ORDER = ["frame_sync", "cic", "carrier", "mixer", "timing", "regfile",
              "filter", "acq", "outbuf", "equalizer", "demapper", "header"]

# C++ optimization of the fault copies. Most unit testbenches build for
# minutes and run for seconds, so they build unoptimized. The frame-sync
# testbench runs for minutes unoptimized and builds for minutes optimized.
UNIT_OPT = {"frame_sync": "-O1"}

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


def run_group(command, work, timeout=None):
    # own process group, so that a time-out also ends the tools below
    proc = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return None, ""
    return proc.returncode, output


def run_make(work, target, unit, timeout=None):
    return run_group(["make", "-s", target + unit, "UNIT_COV=",
                      "UNIT_OPT=" + UNIT_OPT.get(unit, "-O0")], work, timeout)


def run_one(row, jobs_root, timeout):
    start = time.monotonic()
    work = os.path.join(jobs_root, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns(
        "build", ".git", "__pycache__"))
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or row["old"] not in lines[number - 1]:
        shutil.rmtree(work, ignore_errors=True)
        return row, "line gone", 0
    if row["test"].startswith("eqy:"):
        return prove_equivalent(row, work, timeout, start)
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    unit = row["test"][len("unit-"):]
    # a copy that fails stays in place for its logs
    status, _ = run_make(work, "unit-build-", unit)
    if status != 0:
        return row, "no build", time.monotonic() - start
    status, output = run_make(work, "unit-run-", unit, timeout)
    seconds = time.monotonic() - start
    if status is None:
        return row, "not killed, timed out after %d s" % timeout, seconds
    shutil.rmtree(work, ignore_errors=True)
    if status == 0:
        return row, "survived", seconds
    return row, "killed" + (" by the watchdog" if "watchdog" in output else ""), seconds


def prove_equivalent(row, work, timeout, start):
    # The proof script plants the fault in its own copy of the file, so the
    # tree stays unchanged and serves as the gold side.
    script = row["test"][len("eqy:"):]
    status, output = run_group(["eqy", "-f", "-d", "build/eqy-" + row["id"], script],
                               work, timeout)
    if status is None:
        return row, "not proved, timed out after %d s" % timeout, time.monotonic() - start
    seconds = time.monotonic() - start
    if status == 0 and "PASS" in output:
        shutil.rmtree(work, ignore_errors=True)
        return row, "proved equivalent", seconds
    return row, "not proved equivalent", seconds


def run(args):
    table = read_table()
    for row in table:
        row["note"] = row.get("note") or ""
    rows = [row for row in table if row["joined"] == "yes" and
            (not args.ids or row["id"] in args.ids)]
    if not rows:
        print("no joined mutants")
        return 1
    waived = [row["id"] for row in rows if row["note"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        print("%d waived rows, at most %d allowed" % (len(waived), MAX_WAIVED))
        return 1
    others = [row["id"] for row in table if row["joined"] != "yes"]
    if others and not args.ids:
        print("not joined, so not run: " + " ".join(others))
    rows.sort(key=lambda row: UNIT_ORDER.index(row["unit"]))
    jobs_root = os.path.join(ROOT, "build", "mutants")
    os.makedirs(jobs_root, exist_ok=True)
    killed = proved = listed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run_one, row, jobs_root, args.timeout)
                   for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, seconds = future.result()
            if verdict.startswith("killed"):
                killed += 1
            elif verdict == "proved equivalent":
                proved += 1
            elif verdict == "survived" and row["note"].startswith("waived:"):
                listed += 1
                verdict += " (" + row["note"] + ")"
            else:
                # no build, a gone line or a time-out is never a kill
                failed += 1
            print("%s %-10s %-40s %4.0f s" % (row["id"], row["unit"], verdict,
                                              seconds), flush=True)
    print("%d killed, %d proved equivalent, %d survivors waived, %d failed" %
          (killed, proved, listed, failed))
    return 0 if failed == 0 else 1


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
    # seconds of wall-clock time per row, the length of a whole CI run
    p_run.add_argument("--timeout", type=int, default=1800)
    p_run.add_argument("ids", nargs="*", help="only these rows")
    sub.add_parser("relocate")
    args = parser.parse_args()
    commands = {"draw": draw, "run": run, "relocate": relocate}
    return commands[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
