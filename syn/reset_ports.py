#!/usr/bin/env python3
# =============================================================================
# reset_ports.py : port hookup of a netlist for the reset check
# =============================================================================

"""Writes the port declarations, tie-offs and checked control vector of one
netlist module for dy_reset_check_tb.sv.

Usage: reset_ports.py NETLIST MODULE OUTPUT "ZERO" "CHECK"

ZERO and CHECK are space-separated port names, each with an optional bit
range (apb_req_i[38:37]). ZERO inputs are held low and every other input is
X. CHECK outputs make up the checked control vector.
"""

import re
import sys


def ports_of(netlist, module):
    text = open(netlist).read()
    match = re.search(r"\bmodule\s+\\?%s\s*\((.*?)\);(.*?)\bendmodule" % re.escape(module),
                      text, re.S)
    if not match:
        sys.exit("reset_ports.py: module %s not found in %s" % (module, netlist))
    ports = {}
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?\\?([\w$.\[\]]+)\s*;",
            match.group(2), re.M):
        width = int(msb) - int(lsb) + 1 if msb else 1
        ports[name] = (direction, width)
    if not ports:
        sys.exit("reset_ports.py: no ports parsed in %s" % module)
    return ports


def split_spec(spec):
    match = re.fullmatch(r"(\w+)(\[\d+(?::\d+)?\])?", spec)
    if not match:
        sys.exit("reset_ports.py: cannot parse %s" % spec)
    return match.group(1), match.group(2) or ""


def main():
    netlist, module, output, zero, check = sys.argv[1:6]
    ports = ports_of(netlist, module)
    lines = []
    connections = []

    # Declarations
    for name, (direction, width) in ports.items():
        lines.append("  logic [%d:0] %s;" % (width - 1, name) if name not in ("clk_i", "rst_ni")
                     else "")
        connections.append("      .%s(%s)" % (name, name))
    lines = [line for line in lines if line]

    # Inputs at X, control inputs low
    lines.append("  initial begin")
    for name, (direction, width) in ports.items():
        if direction == "input" and name not in ("clk_i", "rst_ni"):
            lines.append("    %s = 'x;" % name)
    for spec in zero.split():
        name, bits = split_spec(spec)
        if ports.get(name, ("", 0))[0] != "input":
            sys.exit("reset_ports.py: %s is not an input of %s" % (name, module))
        lines.append("    %s%s = '0;" % (name, bits))
    lines.append("  end")

    # Unit under test
    lines.append("  %s u_dut (\n%s\n  );" % (module, ",\n".join(connections)))

    # Checked controls, bit 0 first
    pieces = []
    names = []
    for spec in check.split():
        name, bits = split_spec(spec)
        if ports.get(name, ("", 0))[0] != "output":
            sys.exit("reset_ports.py: %s is not an output of %s" % (name, module))
        if bits:
            range_ = [int(x) for x in bits.strip("[]").split(":")]
            low, high = min(range_), max(range_)
        else:
            low, high = 0, ports[name][1] - 1
        pieces.insert(0, name + bits)
        names.extend("%s[%d]" % (name, index) for index in range(low, high + 1))
    if not names:
        sys.exit("reset_ports.py: no control outputs given")
    lines.append("  wire [%d:0] control = {%s};" % (len(names) - 1, ", ".join(pieces)))

    lines.append("  function automatic string control_name(int index);")
    lines.append("    case (index)")
    for index, name in enumerate(names):
        lines.append('      %d: return "%s";' % (index, name))
    lines.append('      default: return "?";')
    lines.append("    endcase")
    lines.append("  endfunction")

    with open(output, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
