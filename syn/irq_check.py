#!/usr/bin/env python3
# =============================================================================
# irq_check.py : flop-driven output pins of a netlist
# =============================================================================

"""Usage: irq_check.py NETLIST MODULE "PINS" LIBERTY...

A cell is a flop if its Liberty group holds an ff group, and a buffer or
inverter if it has one input pin.
"""

import bisect
import gzip
import json
import os
import re
import subprocess
import sys
import tempfile

SEQUENTIAL = re.compile(r"^\s*(ff|latch|statetable)\s*\(", re.M)
CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", re.M)
MAX_DEPTH = 64


def fail(message):
    print("irq-check: FAIL, %s" % message)
    sys.exit(1)


def sequential_cells(libraries):
    flops = set()
    others = set()
    for library in libraries:
        opener = gzip.open if library.endswith(".gz") else open
        try:
            with opener(library, "rt") as handle:
                text = handle.read()
        except OSError as error:
            fail("cannot read %s (%s)" % (library, error))
        cells = [(match.start(), match.group(1)) for match in CELL.finditer(text)]
        for match in SEQUENTIAL.finditer(text):
            index = bisect.bisect(cells, (match.start(), "")) - 1
            if index < 0:
                fail("no cell group before line %d of %s"
                     % (text.count("\n", 0, match.start()) + 1, library))
            (flops if match.group(1) == "ff" else others).add(cells[index][1])
    return flops, others - flops


def read_netlist(netlist, module, libraries):
    with tempfile.TemporaryDirectory() as folder:
        output = os.path.join(folder, "netlist.json")
        script = "".join("read_liberty -lib %s; " % library for library in libraries)
        script += "read_verilog %s; hierarchy -top %s; write_json %s" % (netlist, module, output)
        result = subprocess.run([os.environ.get("YOSYS", "yosys"), "-q", "-p", script],
                                capture_output=True, text=True)
        if result.returncode != 0:
            fail("Yosys cannot read %s: %s" % (netlist, (result.stderr + result.stdout).strip()[-400:]))
        try:
            with open(output) as handle:
                return json.load(handle)["modules"][module]
        except (OSError, ValueError, KeyError) as error:
            fail("no JSON netlist of %s (%s)" % (module, error))


def walk(design, pin, flops, others):
    port = design["ports"].get(pin)
    if not port or port["direction"] != "output" or len(port["bits"]) != 1:
        fail("%s is not a one-bit output of the netlist" % pin)

    # Drivers and input ports by net bit
    # Tap, filler and decap cells of a layout netlist have no Liberty view and
    # no connection, so only a connected cell must have pin directions
    drivers = {}
    for name, cell in design["cells"].items():
        directions = cell.get("port_directions")
        if directions is None:
            if any(cell["connections"].values()):
                fail("cell %s (%s) has no pin directions" % (name, cell["type"]))
            continue
        for pin_name, bits in cell["connections"].items():
            if directions[pin_name] != "input":
                for bit in bits:
                    drivers.setdefault(bit, []).append((name, pin_name))
    inputs = {bit: name for name, entry in design["ports"].items()
              if entry["direction"] != "output" for bit in entry["bits"]}

    # Backwards from the pin
    bit = port["bits"][0]
    path = []
    for _ in range(MAX_DEPTH):
        if isinstance(bit, str):
            return False, path, "driven by constant %s" % bit
        if bit in inputs:
            return False, path, "reaches input port %s" % inputs[bit]
        found = drivers.get(bit, [])
        if len(found) != 1:
            return False, path, "net with %d drivers" % len(found)
        name, output = found[0]
        cell = design["cells"][name]
        path.append("%s %s.%s" % (cell["type"], name, output))
        if cell["type"] in flops:
            return True, path, ""
        if cell["type"] in others:
            return False, path, "sequential cell other than a flop"
        data = [pin_name for pin_name, direction in cell["port_directions"].items()
                if direction == "input"]
        if len(data) != 1:
            return False, path, "cell with %d inputs" % len(data)
        if len(cell["connections"][data[0]]) != 1:
            return False, path, "input %s wider than one bit" % data[0]
        bit = cell["connections"][data[0]][0]
    return False, path, "more than %d cells deep" % MAX_DEPTH


def main():
    if len(sys.argv) < 5:
        fail("usage: irq_check.py NETLIST MODULE \"PINS\" LIBERTY...")
    netlist, module, pins = sys.argv[1:4]
    libraries = sys.argv[4:]
    if not pins.split():
        fail("no pin named")

    flops, others = sequential_cells(libraries)
    if not flops:
        fail("no flop cell in the Liberty files")
    design = read_netlist(netlist, module, libraries)

    status = 0
    for pin in pins.split():
        passed, path, reason = walk(design, pin, flops, others)
        print("irq-check: %s  %s%s" % ("PASS" if passed else "FAIL", " <- ".join([pin] + path),
                                       ", " + reason if reason else ""))
        status |= not passed
    print("irq-check: %s on %s" % ("FAIL" if status else "PASS", netlist))
    sys.exit(status)


if __name__ == "__main__":
    main()
