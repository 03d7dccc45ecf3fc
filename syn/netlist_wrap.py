#!/usr/bin/env python3
# =============================================================================
# netlist_wrap.py : RTL-port wrapper around a unit's netlist
# =============================================================================

"""Writes a module with the unit's RTL name, parameters and ports that
instantiates the unit's synthesized netlist, renamed to UNIT_netlist, so the
netlist can stand in for the RTL file in a simulation build.

Usage: netlist_wrap.py [--beside] RTL NETLIST UNIT OUTPUT [REPLAY]

RTL is the unit's source file, of which only the module header is copied.
NETLIST holds the renamed module UNIT_netlist with flattened ports. The
netlist was synthesized with the unit's default parameters, so the wrapper
stops the simulation when the parent overrides a parameter with another
value or a port differs in width from the netlist's.

With --beside, the RTL (copied into OUTPUT as UNIT_rtl) drives the ports and
the netlist runs on the same inputs. Their outputs are compared at every
falling clock edge out of reset, and the plusarg +UNIT_trace=FILE writes
the inputs and the RTL outputs of every cycle for a replay of the netlist
alone. REPLAY, if given, receives the port hookup of that replay for
dy_netlist_replay_tb.sv.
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
    """Ports in header order, as (name, direction)."""
    body = header.split(") (", 1)[-1]
    body = re.sub(r"/\*.*?\*/", "", body, flags=re.S)
    body = re.sub(r"//.*", "", body)
    ports = []
    for line in body.splitlines():
        match = re.match(r"\s*(input|output|inout)\b.*?(\w+)\s*,?\s*$", line)
        if match:
            ports.append((match.group(2), match.group(1)))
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


def banner(name, description):
    return ["// " + "=" * 77, "// %s : %s" % (name, description), "// " + "=" * 77, ""]


def section(title):
    return ["", "  // " + "=" * 75, "  // " + title, "  // " + "=" * 75, ""]


def checks_of(header, unit, rtl_ports, netlist_ports):
    lines = ["  // Parameters and port widths of the synthesized netlist", "  initial begin"]
    for name, default, is_type in parameters_of(header):
        if is_type:
            condition = "$bits(%s) != $bits(%s)" % (name, default)
        else:
            condition = "%s != %s" % (name, default)
        lines.append('    if (%s) $fatal(1, "%s netlist: parameter %s differs from the synthesized default");'
                     % (condition, unit, name))
    for name, _ in rtl_ports:
        lines.append('    if ($bits(%s) != %d) $fatal(1, "%s netlist: port %s must be %d bits wide");'
                     % (name, netlist_ports[name], unit, name, netlist_ports[name]))
    lines.append("  end")
    return lines


def instance(module, name, connections, parameters=None):
    lines = []
    if parameters:
        lines.append("  %s #(" % module)
        lines.append(",\n".join("      .%s(%s)" % (p, p) for p in parameters))
        lines.append("  ) %s (" % name)
    else:
        lines.append("  %s %s (" % (module, name))
    lines.append(",\n".join("      .%s(%s)" % pair for pair in connections))
    lines.append("  );")
    return lines


def beside_body(unit, header, rtl_ports, netlist_ports):
    inputs = [name for name, direction in rtl_ports if direction == "input" and name != "clk_i"]
    outputs = [name for name, direction in rtl_ports if direction == "output"]
    width = max(len(name) for name in outputs)

    lines = section("RTL and netlist on the same inputs")
    for name in outputs:
        lines.append("  logic [%4d:0] netlist_%s;" % (netlist_ports[name] - 1, name))
    lines.append("")
    lines += instance(unit + "_rtl", "u_rtl", [(name, name) for name, _ in rtl_ports],
                      [name for name, _, _ in parameters_of(header)])
    lines.append("")
    lines += instance(unit + "_netlist", "u_netlist",
                      [(name, name if direction == "input" else "netlist_" + name)
                       for name, direction in rtl_ports])

    lines += section("Output comparison")
    lines.append("  localparam int NumOutputs = %d;" % len(outputs))
    lines.append("")
    lines.append("  int unsigned beside_cycle = 0;")
    lines.append("  int unsigned beside_mismatches = 0;")
    lines.append("  int unsigned port_mismatches[NumOutputs];")
    lines.append("  int unsigned port_first[NumOutputs];")
    lines.append("  int          trace_file = 0;")
    lines.append("  string       trace_name;")
    lines.append("")
    lines.append("  initial begin")
    lines.append('    if ($value$plusargs("%s_trace=%%s", trace_name)) begin' % unit)
    lines.append('      trace_file = $fopen(trace_name, "w");')
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("  // Sampled at the falling edge, when the inputs and outputs of the cycle")
    lines.append("  // have settled")
    lines.append("  always @(negedge clk_i) begin")
    lines.append("    if (rst_ni) begin")
    for index, name in enumerate(outputs):
        lines.append("      if (netlist_%s != %s) begin" % (name, name))
        lines.append("        if (port_mismatches[%d] < 3) begin" % index)
        lines.append('          $display("%s beside: cycle %%0d, %s rtl %%h netlist %%h", beside_cycle, %s,'
                     % (unit, name.ljust(width), name))
        lines.append("                   netlist_%s);" % name)
        lines.append("        end")
        lines.append("        if (port_mismatches[%d] == 0) port_first[%d] = beside_cycle;" % (index, index))
        lines.append("        port_mismatches[%d]++;" % index)
        lines.append("        beside_mismatches++;")
        lines.append("      end")
    lines.append("    end")
    lines.append("")
    lines.append("    if (trace_file != 0) begin")
    lines.append('      $fwrite(trace_file, "%%h %%h\\n", {%s}, {%s});' % (", ".join(inputs), ", ".join(outputs)))
    lines.append("    end")
    lines.append("    beside_cycle++;")
    lines.append("  end")
    lines.append("")
    lines.append("  final begin")
    for index, name in enumerate(outputs):
        lines.append("    if (port_mismatches[%d] != 0) begin" % index)
        lines.append('      $display("%s beside: %s differs in %%0d cycles from cycle %%0d",'
                     % (unit, name.ljust(width)))
        lines.append("               port_mismatches[%d], port_first[%d]);" % (index, index))
        lines.append("    end")
    lines.append('    $display("%s beside: %%0d output mismatches in %%0d cycles", beside_mismatches,'
                 % unit)
    lines.append("             beside_cycle);")
    lines.append("    if (trace_file != 0) $fclose(trace_file);")
    lines.append("  end")
    return lines


def replay_hookup(unit, rtl_ports, netlist_ports):
    """Ports, netlist instance and per-port comparison for the replay bench."""
    inputs = [name for name, direction in rtl_ports if direction == "input" and name != "clk_i"]
    outputs = [name for name, direction in rtl_ports if direction == "output"]
    in_width = sum(netlist_ports[name] for name in inputs)
    out_width = sum(netlist_ports[name] for name in outputs)

    lines = ["  localparam int InWidth = %d;" % in_width,
             "  localparam int OutWidth = %d;" % out_width,
             "  localparam int NumOutputs = %d;" % len(outputs),
             ""]
    for name in inputs + outputs:
        if name != "rst_ni":
            lines.append("  logic [%4d:0] %s;" % (netlist_ports[name] - 1, name))
    lines.append("  logic [InWidth-1:0] in_vector;")
    lines.append("  logic [OutWidth-1:0] expected;")
    lines.append("")
    lines.append("  assign {%s} = in_vector;" % ", ".join(inputs))
    lines.append("")
    lines += instance(unit + "_netlist", "u_netlist", [(name, name) for name, _ in rtl_ports])
    lines.append("")

    lines.append("  // Known bits that differ and bits left unknown, per output")
    lines.append("  int unsigned port_differs[NumOutputs];")
    lines.append("  int unsigned port_unknown[NumOutputs];")
    lines.append("  int unsigned port_first[NumOutputs];")
    lines.append("")
    lines.append("  function automatic string port_name(int index);")
    lines.append("    case (index)")
    for index, name in enumerate(outputs):
        lines.append('      %d: return "%s";' % (index, name))
    lines.append('      default: return "?";')
    lines.append("    endcase")
    lines.append("  endfunction")
    lines.append("")
    lines.append("  task automatic compare_outputs(input int unsigned cycle, inout int unsigned shown);")
    high = out_width - 1
    for index, name in enumerate(outputs):
        low = high - netlist_ports[name] + 1
        lines.append("    begin")
        lines.append("      logic [%d:0] want;" % (netlist_ports[name] - 1))
        lines.append("      want = expected[%d:%d];" % (high, low))
        lines.append("      if (((%s ^ want) & ~(%s ^ %s)) != '0) begin" % (name, name, name))
        lines.append("        if (port_differs[%d] == 0 && port_unknown[%d] == 0) port_first[%d] = cycle;"
                     % (index, index, index))
        lines.append("        port_differs[%d]++;" % index)
        lines.append("        if (shown < 40) begin")
        lines.append('          $display("replay: cycle %%0d, %s rtl %%h netlist %%h", cycle, want, %s);'
                     % (name, name))
        lines.append("          shown++;")
        lines.append("        end")
        lines.append("      end else if ($isunknown(%s)) begin" % name)
        lines.append("        if (port_differs[%d] == 0 && port_unknown[%d] == 0) port_first[%d] = cycle;"
                     % (index, index, index))
        lines.append("        port_unknown[%d]++;" % index)
        lines.append("      end")
        lines.append("    end")
        high = low - 1
    lines.append("  endtask")
    return lines


def main():
    args = sys.argv[1:]
    beside = "--beside" in args
    args = [arg for arg in args if arg != "--beside"]
    if len(args) not in (4, 5) or (len(args) == 5 and not beside):
        sys.exit("usage: netlist_wrap.py [--beside] RTL NETLIST UNIT OUTPUT [REPLAY]")
    rtl, netlist, unit, output = args[:4]
    header = header_of(rtl, unit)
    netlist_ports = netlist_ports_of(netlist, unit + "_netlist")
    rtl_ports = rtl_ports_of(header)

    missing = sorted(set(name for name, _ in rtl_ports) ^ set(netlist_ports))
    if missing:
        sys.exit("netlist_wrap.py: ports of %s differ between RTL and netlist: %s"
                 % (unit, " ".join(missing)))

    if beside:
        lines = banner(unit + ".sv", "RTL and netlist side by side, from syn/netlist_wrap.py")
    else:
        lines = banner(unit + ".sv", "netlist in place of the RTL, from syn/netlist_wrap.py")
    lines += [header, ""]
    lines += checks_of(header, unit, rtl_ports, netlist_ports)
    lines.append("")
    if beside:
        lines += beside_body(unit, header, rtl_ports, netlist_ports)
    else:
        lines += instance(unit + "_netlist", "u_netlist", [(name, name) for name, _ in rtl_ports])
    lines += ["", "endmodule"]

    # The RTL itself, renamed, so both can be linked under one name
    if beside:
        text = open(rtl).read()
        renamed, count = re.subn(r"^module\s+%s\b" % re.escape(unit), "module %s_rtl" % unit, text,
                                 flags=re.M)
        if count != 1:
            sys.exit("netlist_wrap.py: expected one module %s in %s" % (unit, rtl))
        lines += ["", renamed]

    with open(output, "w") as handle:
        handle.write("\n".join(lines) + "\n")

    if len(args) == 5:
        with open(args[4], "w") as handle:
            handle.write("\n".join(replay_hookup(unit, rtl_ports, netlist_ports)) + "\n")


if __name__ == "__main__":
    main()
