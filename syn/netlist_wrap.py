#!/usr/bin/env python3
# =============================================================================
# netlist_wrap.py : RTL-port wrapper around a unit's netlist
# =============================================================================

"""Writes a module with the unit's RTL name, parameters and ports that
instantiates the unit's synthesized netlist, renamed to UNIT_netlist, so the
netlist can stand in for the RTL file in a simulation build.

Usage: netlist_wrap.py RTL NETLIST UNIT OUTPUT

RTL is the unit's source file, of which only the module header is copied.
NETLIST holds the renamed module UNIT_netlist with flattened ports. The
netlist was synthesized with the unit's default parameters, so the wrapper
stops the simulation when the parent overrides a parameter with another
value or a port differs in width from the netlist's.
"""

import re
import sys


def header_of(rtl, unit):
    text = open(rtl).read()
    match = re.search(r"^module\s+%s\b.*?^\);" % re.escape(unit), text, re.S | re.M)
    if not match:
        sys.exit("netlist_wrap.py: no module header of %s in %s" % (unit, rtl))
    return match.group(0)


def parameters_of(header):
    """Parameters that a parent can override, as (name, default, is_type)."""
    found = []
    for line in header.splitlines():
        line = re.sub(r"//.*", "", line).strip()
        if not line.startswith("parameter"):
            continue
        match = re.fullmatch(r"parameter\s+(type\s+)?(?:[\w:]+\s+)*?(\w+)\s*=\s*(.+?)\s*,?", line)
        if not match:
            sys.exit("netlist_wrap.py: cannot parse parameter line: %s" % line)
        found.append((match.group(2), match.group(3), bool(match.group(1))))
    return found


def rtl_ports_of(header):
    body = header.split(") (", 1)[-1]
    body = re.sub(r"/\*.*?\*/", "", body, flags=re.S)
    body = re.sub(r"//.*", "", body)
    ports = []
    for line in body.splitlines():
        match = re.match(r"\s*(?:input|output|inout)\b.*?(\w+)\s*,?\s*$", line)
        if match:
            ports.append(match.group(1))
    if not ports:
        sys.exit("netlist_wrap.py: no ports parsed in the RTL header")
    return ports


def netlist_ports_of(netlist, module):
    text = open(netlist).read()
    match = re.search(r"\bmodule\s+%s\s*\((.*?)\);(.*?)\bendmodule" % re.escape(module), text, re.S)
    if not match:
        sys.exit("netlist_wrap.py: module %s not found in %s" % (module, netlist))
    ports = {}
    for msb, lsb, name in re.findall(r"^\s*(?:input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;",
                                     match.group(2), re.M):
        ports[name] = abs(int(msb) - int(lsb)) + 1 if msb else 1
    if not ports:
        sys.exit("netlist_wrap.py: no ports parsed in %s" % module)
    return ports


def main():
    rtl, netlist, unit, output = sys.argv[1:5]
    header = header_of(rtl, unit)
    netlist_ports = netlist_ports_of(netlist, unit + "_netlist")
    rtl_ports = rtl_ports_of(header)

    missing = sorted(set(rtl_ports) ^ set(netlist_ports))
    if missing:
        sys.exit("netlist_wrap.py: ports of %s differ between RTL and netlist: %s"
                 % (unit, " ".join(missing)))

    lines = [
        "// " + "=" * 77,
        "// %s.sv : netlist in place of the RTL, from syn/netlist_wrap.py" % unit,
        "// " + "=" * 77,
        "",
        header,
        "",
        "  // Parameters and port widths of the synthesized netlist",
        "  initial begin",
    ]
    for name, default, is_type in parameters_of(header):
        if is_type:
            condition = "$bits(%s) != $bits(%s)" % (name, default)
        else:
            condition = "%s != %s" % (name, default)
        lines.append('    if (%s) $fatal(1, "%s netlist: parameter %s differs from the synthesized default");'
                     % (condition, unit, name))
    for name in rtl_ports:
        lines.append('    if ($bits(%s) != %d) $fatal(1, "%s netlist: port %s must be %d bits wide");'
                     % (name, netlist_ports[name], unit, name, netlist_ports[name]))
    lines.append("  end")
    lines.append("")
    lines.append("  %s_netlist u_netlist (" % unit)
    lines.append(",\n".join("      .%s(%s)" % (name, name) for name in rtl_ports))
    lines.append("  );")
    lines.append("")
    lines.append("endmodule")

    with open(output, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
