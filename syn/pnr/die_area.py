#!/usr/bin/env python3
# ============================================================================
# die_area.py : die size of a layout run from its ports
# ============================================================================
"""Writes a make fragment with DIE_AREA and CORE_AREA when the ports of the
synthesized run do not fit around the die that CORE_UTILIZATION gives, and
an empty fragment otherwise."""
import math
import re
import sys

UTILIZATION = 0.40
# pins on M4 and M6 or M5 and M7, one track apart, give about 36 positions
# per um of edge; 30 leaves room for the corners and the macros
PINS_PER_UM = 30.0
MARGIN_UM = 1.08


def port_bits(netlist, top):
    text = open(netlist).read()
    start = re.search(r"^module %s\b" % re.escape(top), text, re.M)
    if not start:
        sys.exit("die_area: no module %s in %s" % (top, netlist))
    body = text[start.start():text.index("endmodule", start.start())]
    bits = 0
    for port in re.finditer(r"^\s*(?:input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?", body, re.M):
        bits += abs(int(port.group(1)) - int(port.group(2))) + 1 if port.group(1) else 1
    return bits


def cell_area(stat, top):
    for text in open(stat):
        found = re.match(r"^\s*Chip area for (?:top )?module '\\?%s': ([\d.]+)" % re.escape(top), text)
        if found:
            return float(found.group(1))
    sys.exit("die_area: no chip area of %s in %s" % (top, stat))


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: die_area.py NETLIST SYNTH_STAT TOP OUTPUT_MK")
    netlist, stat, top, output = sys.argv[1:]
    bits = port_bits(netlist, top)
    side_cells = math.sqrt(cell_area(stat, top) / UTILIZATION)
    side_pins = bits / (4 * PINS_PER_UM)
    with open(output, "w") as fragment:
        fragment.write("# %d port bits, core side %.1f um from cells, %.1f um from ports\n"
                       % (bits, side_cells, side_pins))
        if side_pins > side_cells:
            side = math.ceil(side_pins)
            fragment.write("export CORE_UTILIZATION =\n")
            fragment.write("export DIE_AREA  = 0 0 %.2f %.2f\n" % (side + 2 * MARGIN_UM, side + 2 * MARGIN_UM))
            fragment.write("export CORE_AREA = %.2f %.2f %.2f %.2f\n"
                           % (MARGIN_UM, MARGIN_UM, side + MARGIN_UM, side + MARGIN_UM))


if __name__ == "__main__":
    main()
