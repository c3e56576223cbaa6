#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run the planted-fault table
# =============================================================================
"""Planted faults (mutants) are deliberate test bugs.

draw: picks lines once with shuf across the units, half in control logic, and
      gives each the first operator of a fixed list that applies to it. Later
      draws only add rows.
run:  builds the unit testbenches of the tree, then applies each joined
      fault to a copy of the tree and runs the unit's test there, longest
      units first. A test of unit-<name>:<case>,<case> runs only those cases
      of the testbench (+test=<case>), one run each. A failing test (or its
      cycle watchdog) kills the mutant, and the run stops at the first FAIL
      line. A build error,
      a line that is gone or a run past the wall-clock limit is no kill and
      fails the run. A row whose test is eqy:<script> is an equivalence proof
      instead: the script plants the fault in its own copy, and eqy must
      prove that copy equal to the tree.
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
import threading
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


# Every copy of a unit builds the same C++ as the unit's own build in the
# tree but for the files of its fault, so all of them use the cache of the
# tree. Paths below the tree are taken relative to the build folder, which
# makes those of a copy equal to those of the tree.
def cache_env():
    env = dict(os.environ)
    env.update(CCACHE_DIR=os.path.join(ROOT, "build", "ccache"),
               CCACHE_BASEDIR=ROOT)
    return env


# A unit testbench prints FAIL for every failed check and ends with a
# failure when it has printed one, so a fault copy is killed at its first.
FAILED_CHECK = re.compile(r"^FAIL\b")


def end_simulations(session):
    """Kill the simulators of a session, so that the shell and make above
    them see the failure and wait for them, which keeps their processor
    time in the totals."""
    for name in os.listdir("/proc"):
        if not name.isdigit():
            continue
        try:
            with open("/proc/%s/stat" % name) as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
            if int(fields[3]) != session:
                continue
            with open("/proc/%s/cmdline" % name, "rb") as handle:
                program = handle.read().split(b"\0")[0]
            if program.endswith(b"/sim"):
                os.kill(int(name), signal.SIGKILL)
        except (OSError, IndexError, ValueError):
            continue


def run_group(command, work, timeout=None, env=None, stop_at=None):
    """Return the exit status (None after a time-out), the output and the
    processor seconds of the command and everything it waited for. A line
    that matches stop_at ends the simulators of the command."""
    # The simulator's output goes to a pipe, where it would be written in
    # blocks, so it is written by lines to catch the first failed check.
    if stop_at:
        command = ["stdbuf", "-oL"] + command
    # own process group, so that a time-out also ends the tools below
    proc = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True,
                            start_new_session=True, env=env)
    chunks = []
    stopped = []

    def read():
        for line in proc.stdout:
            chunks.append(line)
            if stop_at and not stopped and stop_at.match(line):
                stopped.append(line)
                end_simulations(proc.pid)

    reader = threading.Thread(target=read)
    reader.start()
    deadline = None if timeout is None else time.monotonic() + timeout
    timed_out = False
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            break
        if deadline is not None and time.monotonic() > deadline:
            os.killpg(proc.pid, signal.SIGKILL)
            pid, status, usage = os.wait4(proc.pid, 0)
            timed_out = True
            break
        time.sleep(0.2)
    # the wait is done here, so Popen must not wait again
    proc.returncode = os.waitstatus_to_exitcode(status)
    reader.join()
    proc.stdout.close()
    cpu = usage.ru_utime + usage.ru_stime
    if timed_out:
        return None, "", cpu
    # a stopped run fails, whatever the tools above the simulator return
    return proc.returncode or (1 if stopped else 0), "".join(chunks), cpu


def run_make(work, target, unit, timeout=None, env=None, args="", pch_from="",
             stop_at=None):
    return run_group(["make", "-s", target + unit, "UNIT_ARGS=" + args,
                      "UNIT_PCH_FROM=" + pch_from], work, timeout, env, stop_at)


def split_test(test):
    """unit-<name>[:<case>,...] -> unit name and the cases, [] for all"""
    target, _, cases = test.partition(":")
    return target[len("unit-"):], [c for c in cases.split(",") if c]


def run_copy(row, jobs_root, timeout):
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
        return row, "line gone", 0, (0, 0)
    if row["test"].startswith("eqy:"):
        return prove_equivalent(row, work, timeout, start)
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    unit, cases = split_test(row["test"])
    env = cache_env()
    # a copy that fails stays in place for its logs
    status, _, build_cpu = run_make(work, "unit-build-", unit, env=env,
                                    pch_from=os.path.join(ROOT, "build", "unit-" + unit))
    if status != 0:
        return row, "no build", time.monotonic() - start, (build_cpu, 0)
    # one run per case, stopping at the first that fails
    run_cpu = 0
    for case in cases or [""]:
        status, output, cpu = run_make(work, "unit-run-", unit, timeout, env,
                                       "+test=" + case if case else "",
                                       stop_at=FAILED_CHECK)
        run_cpu += cpu
        if status != 0:
            break
    seconds = time.monotonic() - start
    if status is None:
        return row, "not killed, timed out after %d s" % timeout, seconds, (build_cpu, run_cpu)
    shutil.rmtree(work, ignore_errors=True)
    if status == 0:
        return row, "survived", seconds, (build_cpu, run_cpu)
    # the frame-sync testbench names its watchdog in its closing line too
    watchdog = any("watchdog" in line and not line.startswith("longest case")
                   for line in output.splitlines())
    verdict = "killed" + (" by the watchdog" if watchdog else "")
    return row, verdict, seconds, (build_cpu, run_cpu)


def prove_equivalent(row, work, timeout, start):
    # The proof script plants the fault in its own copy of the file, so the
    # tree stays unchanged and serves as the gold side.
    script = row["test"][len("eqy:"):]
    status, output, cpu = run_group(["eqy", "-f", "-d", "build/eqy-" + row["id"], script],
                                    work, timeout)
    if status is None:
        return row, "not proved, timed out after %d s" % timeout, time.monotonic() - start, (0, cpu)
    seconds = time.monotonic() - start
    if status == 0 and "PASS" in output:
        shutil.rmtree(work, ignore_errors=True)
        return row, "proved equivalent", seconds, (0, cpu)
    return row, "not proved equivalent", seconds, (0, cpu)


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
    units = []
    for row in rows:
        unit = split_test(row["test"])[0] if row["test"].startswith("unit-") else None
        if unit and unit not in units:
            units.append(unit)
    killed = proved = listed = failed = 0
    build_total = run_total = 0

    # Tree builds
    # The copies take every object that their fault leaves unchanged from
    # the cache that these builds fill. Verilator skips a build whose
    # sources are unchanged, so a tree that make test has built costs little.
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        builds = pool.map(lambda unit: (unit, run_make(ROOT, "unit-build-", unit, env=cache_env())), units)
        for unit, (status, output, cpu) in builds:
            build_total += cpu
            print("tree %-10s %-40s cpu %4.0f s build" %
                  (unit, "built" if status == 0 else "no build", cpu), flush=True)
            if status != 0:
                print(output[-4000:])
                failed += 1
    if failed:
        print("%d unit builds of the tree failed" % failed)
        return 1

    jobs_root = os.path.join(ROOT, "build", "mutants")
    os.makedirs(jobs_root, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run_copy, row, jobs_root, args.timeout)
                   for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, seconds, (build_cpu, run_cpu) = future.result()
            build_total += build_cpu
            run_total += run_cpu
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
            print("%s %-10s %-40s %4.0f s, cpu %4.0f s build, %4.0f s run" %
                  (row["id"], row["unit"], verdict, seconds, build_cpu, run_cpu),
                  flush=True)
    print("cpu %.0f s in builds, %.0f s in runs and proofs" % (build_total, run_total))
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
