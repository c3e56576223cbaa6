#!/usr/bin/env python3
# ============================================================================
# gate_x_unit.py : reset testbench for one unit netlist from unknown state
# ============================================================================
"""Writes an Icarus testbench around one unit netlist. The inputs are held
at zero (an AXI4-Stream ready at one), reset is held for 16 clocks and
released for 64, and the named control outputs must be known from the second
clock on. The testbench is the unit-level form of syn/pnr/gate_x_tb.v."""
import re
import sys

RESET_CLOCKS = 16
AFTER_CLOCKS = 64
HELD_HIGH = ("m_axis_tready",)


def ports(netlist, top):
    text = open(netlist).read()
    start = re.search(r"^module %s\b" % re.escape(top), text, re.M)
    if not start:
        sys.exit("gate_x_unit: no module %s in %s" % (top, netlist))
    body = text[start.start():text.index("endmodule", start.start())]
    found = []
    for port in re.finditer(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*;", body, re.M):
        width = abs(int(port.group(2)) - int(port.group(3))) + 1 if port.group(2) else 1
        found.append((port.group(1), port.group(4).lstrip("\\"), width))
    return found


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: gate_x_unit.py NETLIST TOP OUTPUT...")
    netlist, top, checked = sys.argv[1], sys.argv[2], sys.argv[3:]
    listed = ports(netlist, top)
    outputs = {name for kind, name, _ in listed if kind == "output"}
    missing = [name for name in checked if name not in outputs]
    if missing:
        sys.exit("gate_x_unit: %s has no output %s" % (top, ", ".join(missing)))

    lines = ["`timescale 1ns / 1ps", "", "module gate_x_tb;", "",
             "  reg clk;", "  reg rst_n;", "  integer errors;", "  integer cycle;", ""]
    for kind, name, width in listed:
        if kind == "output":
            lines.append("  wire [%d:0] %s;" % (width - 1, name))
    lines += ["", "  %s u_dut (" % top]
    connections = []
    for kind, name, width in listed:
        if name in ("clk", "rst_n"):
            connections.append("      .%s(%s)" % (name, name))
        elif kind == "input":
            value = "{%d{1'b1}}" % width if name in HELD_HIGH else "{%d{1'b0}}" % width
            connections.append("      .%s(%s)" % (name, value))
        else:
            connections.append("      .%s(%s)" % (name, name))
    lines.append(",\n".join(connections))
    lines += ["  );", "",
              "  initial begin", "    clk = 1'b0;", "    forever #1.176 clk = ~clk;", "  end", "",
              "  task check_known;", "    begin"]
    for name in checked:
        lines += ["      if (^%s === 1'bx) begin" % name,
                  "        $display(\"gate-x: cycle %%0d %s=%%b unknown\", cycle, %s);" % (name, name),
                  "        errors = errors + 1;",
                  "      end"]
    lines += ["    end", "  endtask", "",
              "  initial begin",
              "    errors = 0;",
              "    rst_n = 1'b0;",
              "    for (cycle = 0; cycle < %d; cycle = cycle + 1) begin" % (RESET_CLOCKS + AFTER_CLOCKS),
              "      if (cycle == %d) rst_n = 1'b1;" % RESET_CLOCKS,
              "      @(negedge clk);",
              "      if (cycle >= 1) check_known;",
              "    end",
              "    if (errors == 0) $display(\"gate-x: PASS, %s %s known from cycle 1 to %%0d\", cycle - 1);"
              % (top, " ".join(checked)),
              "    else $display(\"gate-x: FAIL, %s, %%0d errors\", errors);" % top,
              "    $finish;",
              "  end", "", "endmodule"]
    print("\n".join(lines))


if __name__ == "__main__":
    main()
