#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : one summary line per layout run
# ============================================================================
"""Reads the summary that syn/pnr/report.tcl writes at the end of each layout
run and the detailed router's violation report, prints one line per run and
exits non-zero if a report or section is missing or a run misses its target
(negative slack, a violation, an unrouted net or another clock period)."""
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
PERIOD_PS = 2353.0
CORNERS = ("WC", "BC")
DESIGN_KEYS = ("top", "cells", "macros", "area", "utilization", "period")


def read_summary(path):
    sections = {}
    current = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip():
            continue
        header = re.fullmatch(r"== (.+)", text.strip())
        if header:
            current = sections.setdefault(header.group(1), {})
            continue
        field = re.fullmatch(r"(\w+) (\S+)", text.strip())
        if current is None or not field:
            raise ValueError("%s:%d: unparsed line '%s'" % (path, number, text))
        current[field.group(1)] = field.group(2)
    return sections


def count_violations(path):
    # the router lists each remaining violation under a "violation type" line
    return sum(1 for text in path.read_text().splitlines() if text.startswith("violation type"))


def number(section, key, where):
    if key not in section:
        raise ValueError("%s: no '%s'" % (where, key))
    if section[key] == "none":
        raise ValueError("%s: '%s' has no constrained path" % (where, key))
    return float(section[key])


def last_stage(base, run):
    """Names the newest flow log of an unfinished run, or says there is none."""
    logs = sorted((base / "logs" / PLATFORM / run / "base").glob("[0-9]_*.log"))
    if not logs:
        return "not started"
    return "unfinished, last stage %s" % logs[-1].name.split(".")[0]


def check_run(home, run):
    """Returns the printed line and the list of misses of one run."""
    base = home / run
    reports = base / "reports" / PLATFORM / run / "base"
    summary_path = reports / "sir_pnr.rpt"
    drc_path = reports / "5_route_drc.rpt"
    for path in (summary_path, drc_path):
        if not path.is_file():
            raise ValueError("%s: missing %s (%s)" % (run, path.name, last_stage(base, run)))
    sections = read_summary(summary_path)
    for name in ["design", "route"] + ["timing " + c for c in CORNERS]:
        if name not in sections:
            raise ValueError("%s: section '%s' missing from %s" % (run, name, summary_path))
    design = sections["design"]
    for key in DESIGN_KEYS:
        if key not in design:
            raise ValueError("%s: no '%s' in section 'design'" % (run, key))

    misses = []
    period = number(design, "period", run)
    if abs(period - PERIOD_PS) > 0.05:
        misses.append("clock period %.1f ps" % period)
    columns = []
    for corner in CORNERS:
        timing = sections["timing " + corner]
        setup = number(timing, "setup", "%s %s" % (run, corner))
        hold = number(timing, "hold", "%s %s" % (run, corner))
        columns.append("%s %+8.1f %+7.1f" % (corner, setup, hold))
        if setup < 0:
            misses.append("%s setup %.1f ps" % (corner, setup))
        if hold < 0:
            misses.append("%s hold %.1f ps" % (corner, hold))
    drc = count_violations(drc_path)
    unrouted = int(number(sections["route"], "unrouted", run))
    if drc:
        misses.append("%d DRC" % drc)
    if unrouted:
        misses.append("%d unrouted nets" % unrouted)

    line = "%-16s %-22s %7d %10.1f %6.1f  %s  %5d  %s" % (
        run, design["top"], int(design["cells"]), float(design["area"]),
        float(design["utilization"]), "  ".join(columns), drc,
        "met" if not misses else "MISSED " + ", ".join(misses))
    return line, misses


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py LAYOUT_HOME RUN...")
    home = Path(sys.argv[1])
    print("%-16s %-22s %7s %10s %6s  %-19s  %-19s  %5s  %s" % (
        "run", "top", "cells", "area um2", "util%", "WC setup/hold ps", "BC setup/hold ps",
        "DRC", "status"))
    failed = 0
    for run in sys.argv[2:]:
        try:
            line, misses = check_run(home, run)
        except (OSError, ValueError) as error:
            print("%-16s ERROR %s" % (run, error))
            failed += 1
            continue
        print(line)
        failed += bool(misses)
    print("pnr: %d runs, %d met, %d failed" % (len(sys.argv) - 2, len(sys.argv) - 2 - failed, failed))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
