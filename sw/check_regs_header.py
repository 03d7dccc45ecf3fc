#!/usr/bin/env python3
# =============================================================================
# check_regs_header.py : compare the register header with the map
# =============================================================================
"""Checks sw/dy_imd_regs.h against the register table of doc/interface.rst
and the address constants of rtl/regs/dy_regs.sv. Exits nonzero on any
difference, and also when a file or the table cannot be read."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DOC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "dy_imd_regs.h"
RTL = ROOT / "rtl" / "regs" / "dy_regs.sv"

NUM_QP_ENTRIES = 52
ROW = re.compile(r"^(0x[0-9A-Fa-f]{3})(\+8i)?\s+([A-Z0-9_]+)(\[i\])?\s+(RO|RW|W1S|W1C)\s+(.*)$")
FIELD = re.compile(r"^\[(\d+)(?::(\d+))?\]")
DEFINE = re.compile(r"^#define\s+(DY_IMD_[A-Z0-9_]+)\s+0x([0-9A-Fa-f]+)u\s*$")
DEFINE_DEC = re.compile(r"^#define\s+(DY_IMD_[A-Z0-9_]+)\s+(\d+)u\s*$")
INDEXED = re.compile(r"^#define\s+(DY_IMD_[A-Z0-9_]+)\(i\)\s+\(0x([0-9A-Fa-f]+)u \+ 8u \* \(unsigned\)\(i\)\)\s*$")
RTL_ADDR = re.compile(r"localparam\s+apb_addr_t\s+Addr(\w+)\s*=\s*12'h([0-9A-Fa-f]+)\s*;")

errors = []


def fail(message):
    errors.append(message)


def snake(name):
    return re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", name).upper()


def field_mask(text):
    mask = 0
    for item in text.split(","):
        match = FIELD.match(item.strip())
        if match:
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            mask |= ((1 << (high - low + 1)) - 1) << low
    return mask


# Register table of the interface document
doc = {}
row = None
for line in DOC.read_text(encoding="utf-8").splitlines():
    match = ROW.match(line.strip())
    if match:
        offset, indexed, name, _, access, fields = match.groups()
        row = {"offset": int(offset, 16), "indexed": bool(indexed),
               "access": access, "mask": field_mask(fields), "fields": fields}
        doc[name] = row
    elif row and line[:1].isspace() and line.strip().startswith("["):
        # Fields continued on the next line of the table
        row["fields"] += " " + line.strip()
        row["mask"] = field_mask(row["fields"])
    else:
        row = None
if len(doc) < 30:
    fail(f"{DOC.name}: register table not found ({len(doc)} rows read)")

# Header
offsets, indexed, masks, values = {}, {}, {}, {}
for line in HEADER.read_text(encoding="utf-8").splitlines():
    for pattern in (DEFINE, DEFINE_DEC):
        match = pattern.match(line)
        if match:
            name = match.group(1)[len("DY_IMD_"):]
            value = int(match.group(2), 16 if pattern is DEFINE else 10)
            if name.endswith("_MASK"):
                masks[name] = value
            elif name.endswith("_SHIFT") or name.endswith("_VALUE") or name == "NUM_QP_ENTRIES":
                values[name] = value
            else:
                offsets[name] = value
    match = INDEXED.match(line)
    if match:
        indexed[match.group(1)[len("DY_IMD_"):]] = int(match.group(2), 16)
if not offsets:
    fail(f"{HEADER.name}: no offsets read")

for name, reg in doc.items():
    table = indexed if reg["indexed"] else offsets
    if name not in table:
        fail(f"header: {name} missing")
    elif table[name] != reg["offset"]:
        fail(f"header: {name} at 0x{table[name]:03X}, document 0x{reg['offset']:03X}")
for name in offsets:
    if name not in doc:
        fail(f"header: {name} is not in the document")

# Field masks, each assigned to the longest register name it starts with
union = {}
for name, value in masks.items():
    owners = [reg for reg in doc if name.startswith(reg + "_")]
    if not owners:
        fail(f"header: mask {name} belongs to no register")
        continue
    owner = max(owners, key=len)
    if union.get(owner, 0) & value:
        fail(f"header: mask {name} overlaps another field of {owner}")
    union[owner] = union.get(owner, 0) | value
    shift = values.get(name[:-len("_MASK")] + "_SHIFT")
    if shift is None or (value >> shift) << shift != value or not (value >> shift) & 1:
        fail(f"header: {name} does not start at its shift")
for name, reg in doc.items():
    if reg["mask"] and union.get(name, 0) != reg["mask"]:
        fail(f"header: fields of {name} 0x{union.get(name, 0):08X}, document 0x{reg['mask']:08X}")

for name in ("ID", "VERSION"):
    documented = int(doc[name]["fields"].split()[0].replace("_", ""), 16) if name in doc else None
    if values.get(name + "_VALUE") != documented:
        fail(f"header: {name}_VALUE differs from the document")
if values.get("NUM_QP_ENTRIES") != NUM_QP_ENTRIES:
    fail("header: NUM_QP_ENTRIES")

# Address constants of the register block
rtl = {snake(name): int(value, 16) for name, value in RTL_ADDR.findall(RTL.read_text(encoding="utf-8"))}
if not rtl:
    fail(f"{RTL.name}: no address constants read")
ranges = {"WEIGHT_FIRST": offsets.get("W_ZERO"), "WEIGHT_LAST": offsets.get("W_COTHER"),
          "LAMBDA_FIRST": indexed.get("LAMBDA"),
          "LAMBDA_LAST": indexed.get("LAMBDA_SATD", 0) + 8 * (NUM_QP_ENTRIES - 1),
          "CONFIG_FIRST": offsets.get("LUMA_BASE_LO")}
for name, value in rtl.items():
    expected = ranges.get(name, offsets.get(name))
    if expected is None:
        fail(f"rtl: Addr constant {name} has no header counterpart")
    elif value != expected:
        fail(f"rtl: {name} at 0x{value:03X}, header 0x{expected:03X}")
# Weights are one array in the RTL, addressed from its first to its last word
for name, offset in offsets.items():
    in_weights = rtl.get("WEIGHT_FIRST", 1) <= offset <= rtl.get("WEIGHT_LAST", 0)
    if name not in rtl and not in_weights:
        fail(f"rtl: no Addr constant for {name}")

for message in errors:
    print("FAIL:", message)
print(f"{len(doc)} registers in the document, {len(offsets) + len(indexed)} offsets and "
      f"{len(masks)} masks in the header, {len(rtl)} constants in the RTL: "
      f"{'PASS' if not errors else 'FAILED'}")
sys.exit(1 if errors else 0)
