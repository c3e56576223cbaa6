#!/usr/bin/env python3
# ============================================================================
# pnr_screen.py : port paths of layout runs from their netlists
# ============================================================================
import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
GROUPS = ("in_to_reg", "reg_to_out", "reg_to_reg", "in_to_out")


# ----------------------------------------------------------------------------
# RTL instance tree
# ----------------------------------------------------------------------------
def skip_parens(text, pos):
    depth = 0
    while pos < len(text):
        if text[pos] == "(":
            depth += 1
        elif text[pos] == ")":
            depth -= 1
            if depth == 0:
                return pos + 1
        pos += 1
    return pos


def read_instances():
    """Map each module to its instance names and their module types."""
    modules = {}
    for path in glob.glob(os.path.join(ROOT, "rtl", "*", "*.v")) + [os.path.join(ROOT, "rtl", "sir_demod.v")]:
        with open(path) as handle:
            text = re.sub(r"//[^\n]*|/\*.*?\*/", "", handle.read(), flags=re.S)
        for body in re.finditer(r"\bmodule\s+(\w+)(.*?)\bendmodule\b", text, re.S):
            instances = {}
            inner = body.group(2)
            for match in re.finditer(r"\b(sir_\w+)\s*(?=[#\w])", inner):
                pos = match.end()
                if inner[pos] == "#":
                    pos = skip_parens(inner, inner.index("(", pos))
                name = re.match(r"\s*(\w+)\s*(\[[^\]]*\])?\s*\(", inner[pos:])
                if name:
                    instances[name.group(1)] = match.group(1)
            modules[body.group(1)] = instances
    return modules


def split_path(name):
    """Split a flattened name on dots outside brackets and escaped parts."""
    parts, depth, current = [], 0, ""
    for char in name:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        if char == "." and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
    parts.append(current)
    return parts


def locate(modules, top, name):
    """RTL module and signal of a register pin or port of the netlist."""
    if "/" not in name:
        # a port, or a pin of a cut instance named <instance>__<pin>
        if "__" in name:
            instance, pin = name.rsplit("__", 1)
            label = re.sub(r"_\d+_$", "", instance.split("__")[-1])
            if label in modules.get(top, {}):
                return modules[top][label], pin
        return top, name
    cell = name.rsplit("/", 1)[0].lstrip("\\")
    cell = re.sub(r"\$.*$", "", cell)
    module, parts = top, split_path(cell)
    while len(parts) > 1:
        label = re.sub(r"\[.*\]$", "", parts[0])
        if label in modules.get(module, {}):
            module = modules[module][label]
            parts = parts[1:]
            continue
        break
    return module, ".".join(parts)


# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------
def sta_libs():
    lib_dir = os.path.join(os.environ["FLOW_HOME"], "platforms", "asap7", "lib", "NLDM")
    libs = sorted(glob.glob(os.path.join(lib_dir, "asap7sc7p5t_*_RVT_SS_nldm_2*.lib*")))
    return libs + [os.path.join(lib_dir, "fakeregfile_%s.lib" % m) for m in ("32x46", "64x64", "128x64")]


def design_name(run):
    with open(os.path.join(ROOT, "syn", "pnr", run + ".mk")) as handle:
        match = re.search(r"^export DESIGN_NAME\s*=\s*(\S+)", handle.read(), re.M)
    return match.group(1)


def screen(run, netlist, report):
    env = dict(os.environ, SIR_ROOT=ROOT, SIR_NETLIST=netlist, SIR_TOP=design_name(run),
               SIR_STA_LIBS=" ".join(sta_libs()))
    with open(report, "w") as handle:
        subprocess.run(["sta", "-exit", os.path.join(ROOT, "syn", "pnr", "screen.tcl")],
                       env=env, stdout=handle, stderr=subprocess.STDOUT, check=False)


def parse(report, modules, top):
    result = {"worst": {}, "paths": [], "outputs": None, "pairs": None, "done": False}
    with open(report) as handle:
        for line in handle:
            if not line.startswith("screen: "):
                continue
            words = line.split()
            if words[1] == "worst":
                result["worst"][words[2]] = None if words[3] == "none" else float(words[3])
            elif words[1] == "path":
                group, slack, start, end = words[2], float(words[3]), words[4], words[5]
                result["paths"].append({
                    "group": group, "slack": slack, "start": start, "end": end,
                    "from": locate(modules, top, start), "to": locate(modules, top, end),
                    "nets": words[6:]})
            elif words[1] == "in_to_out":
                result["outputs"], result["pairs"] = int(words[3]), int(words[5])
            elif words[1] == "done":
                result["done"] = True
    missing = [group for group in GROUPS if group not in result["worst"]]
    if not result["done"] or missing or result["pairs"] is None:
        raise RuntimeError("%s: incomplete report" % report)
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", help="synthesized netlist of the run")
    parser.add_argument("run", help="layout run, as in syn/pnr/runs.mk")
    parser.add_argument("report", help="STA report written here")
    args = parser.parse_args()
    screen(args.run, args.netlist, args.report)
    top = design_name(args.run)
    try:
        result = parse(args.report, read_instances(), top)
    except RuntimeError as error:
        print("pnr_screen: %s" % error)
        return 1
    worst = result["worst"]
    print("%s %s" % (args.run, " ".join(
        "%s=%s" % (g, "none" if worst[g] is None else "%.1f" % worst[g]) for g in GROUPS)))
    print("%s in_to_out outputs %d pairs %d" % (args.run, result["outputs"], result["pairs"]))
    for path in result["paths"]:
        print("%s %-10s %8.1f %s -> %s | %s.%s -> %s.%s | %s" % (
            args.run, path["group"], path["slack"], path["start"], path["end"],
            path["from"][0], path["from"][1], path["to"][0], path["to"][1], " ".join(path["nets"][:6])))
    return 0 if all(v is None or v >= 0 for v in worst.values()) else 2


if __name__ == "__main__":
    sys.exit(main())
