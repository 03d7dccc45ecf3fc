#!/usr/bin/env python3
# =============================================================================
# check_regs_header.py : compare the register header with the map
# =============================================================================
"""Checks sw/dy_imd_regs.h against the register table of doc/interface.rst
and the address constants of rtl/regs/dy_regs.sv. Exits nonzero on any
difference, and also when a file, a table row, a field or a define cannot be
read."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DOC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "dy_imd_regs.h"
RTL = ROOT / "rtl" / "regs" / "dy_regs.sv"

NUM_QP_ENTRIES = 52
MIN_REGISTERS = 30
RULER = re.compile(r"^=+(\s+=+)+\s*$")
ROW = re.compile(r"^(0x[0-9A-Fa-f]{3})(\+8i)?\s+([A-Z0-9_]+)(\[i\])?\s+(RO|RW|W1S|W1C)\s+(\S.*)$")
FIELD = re.compile(r"^\[(\d+)(?::(\d+))?\]\s*(.*)$")
FIELD_NAME = re.compile(r"^[A-Z][A-Z0-9_]*$")
CONSTANT = re.compile(r"^0x([0-9A-Fa-f_]+)$")
DEFINE = re.compile(r"^#define\s+(DY_IMD_[A-Z0-9_]+)\s+0x([0-9A-Fa-f]+)u\s*$")
DEFINE_DEC = re.compile(r"^#define\s+(DY_IMD_[A-Z0-9_]+)\s+(\d+)u\s*$")
INDEXED = re.compile(r"^#define\s+(DY_IMD_[A-Z0-9_]+)\(i\)\s+\(0x([0-9A-Fa-f]+)u \+ 8u \* \(unsigned\)\(i\)\)\s*$")
GUARD = re.compile(r"^#define\s+DY_IMD_REGS_H\s*$")
RTL_ADDR = re.compile(r"localparam\s+apb_addr_t\s+Addr(\w+)\s*=\s*12'h([0-9A-Fa-f]+)\s*;")

errors = []


def fail(message):
    errors.append(message)


def snake(name):
    return re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", name).upper()


def read(path):
    try:
        return path.read_text(encoding="utf-8").splitlines()
    except OSError as error:
        fail(f"{path.name}: {error.strerror}")
        return []


def parse_fields(name, text):
    """Returns the value of a constant register, or a list of (mask, low, field name)."""
    constant = CONSTANT.match(text.split()[0])
    if constant and len(text.split()) == 1:
        return int(constant.group(1).replace("_", ""), 16)
    fields = []
    # A field starts at a bracket, so commas inside a description stay with it
    for item in re.split(r",\s*(?=\[)", text):
        match = FIELD.match(item.strip())
        if not match:
            fail(f"document: field '{item.strip()}' of {name} not read")
            continue
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        if not 0 <= low <= high <= 31:
            fail(f"document: field [{high}:{low}] of {name} out of order or range")
            continue
        label = match.group(3).strip()
        fields.append((((1 << (high - low + 1)) - 1) << low, low,
                       label if FIELD_NAME.match(label) else None))
    return fields


# =============================================================================
# Register table of the interface document
# =============================================================================

doc_lines = read(DOC)
start = next((n for n, line in enumerate(doc_lines) if line.strip().endswith("Register map")), None)
rulers = [] if start is None else [n for n in range(start, len(doc_lines)) if RULER.match(doc_lines[n])][:3]
if len(rulers) < 3:
    fail(f"{DOC.name}: register map table not found")

doc = {}
name = None
for line in doc_lines[rulers[1] + 1:rulers[2]] if len(rulers) == 3 else []:
    if not line.strip():
        continue
    match = ROW.match(line)
    if match:
        offset, plus, name, suffix, access, text = match.groups()
        if bool(plus) != bool(suffix):
            fail(f"document: {name} has an indexed address or name but not both")
        if name in doc:
            fail(f"document: {name} listed twice")
        doc[name] = {"offset": int(offset, 16), "indexed": bool(plus), "access": access, "text": text}
    elif name and line[:1].isspace() and line.strip().startswith("["):
        # Fields continued on the next line of the table
        doc[name]["text"] = doc[name]["text"].rstrip(", ") + ", " + line.strip()
    else:
        fail(f"document: register row '{line.strip()}' not read")
        name = None
if len(doc) < MIN_REGISTERS:
    fail(f"{DOC.name}: {len(doc)} register rows read, at least {MIN_REGISTERS} expected")

for name, reg in doc.items():
    reg["fields"] = parse_fields(name, reg["text"])
    if isinstance(reg["fields"], list):
        if not reg["fields"]:
            fail(f"document: {name} has no field")
        reg["mask"] = 0
        for mask, _, _ in reg["fields"]:
            if reg["mask"] & mask:
                fail(f"document: fields of {name} overlap")
            reg["mask"] |= mask

seen = {}
for name, reg in doc.items():
    if reg["offset"] % 4:
        fail(f"document: {name} at 0x{reg['offset']:03X} is not word aligned")
    if reg["offset"] in seen:
        fail(f"document: {name} and {seen[reg['offset']]} share 0x{reg['offset']:03X}")
    seen[reg["offset"]] = name

# =============================================================================
# Header
# =============================================================================

offsets, indexed, masks, values = {}, {}, {}, {}
for line in read(HEADER):
    if not line.startswith("#define") or GUARD.match(line):
        continue
    match = INDEXED.match(line)
    if match:
        indexed[match.group(1)[len("DY_IMD_"):]] = int(match.group(2), 16)
        continue
    match = DEFINE.match(line) or DEFINE_DEC.match(line)
    if not match:
        fail(f"header: define '{line.strip()}' not read")
        continue
    name = match.group(1)[len("DY_IMD_"):]
    value = int(match.group(2), 16 if match.re is DEFINE else 10)
    if name.endswith("_MASK"):
        masks[name] = value
    elif name.endswith("_SHIFT") or name.endswith("_VALUE") or name == "NUM_QP_ENTRIES":
        values[name] = value
    else:
        offsets[name] = value
if not offsets:
    fail(f"{HEADER.name}: no offsets read")

# Offsets
for name, reg in doc.items():
    table = indexed if reg["indexed"] else offsets
    if name not in table:
        fail(f"header: {name} missing")
    elif table[name] != reg["offset"]:
        fail(f"header: {name} at 0x{table[name]:03X}, document 0x{reg['offset']:03X}")
for name in list(offsets) + list(indexed):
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
    if not isinstance(reg["fields"], list):
        if union.get(name):
            fail(f"header: constant register {name} has field masks")
        if values.get(name + "_VALUE") != reg["fields"]:
            fail(f"header: {name}_VALUE differs from the document")
        continue
    if union.get(name, 0) != reg["mask"]:
        fail(f"header: fields of {name} 0x{union.get(name, 0):08X}, document 0x{reg['mask']:08X}")
    # A field named in the document must have the same name in the header
    for mask, low, label in reg["fields"]:
        if label is None:
            continue
        field = f"{name}_{label}"
        if masks.get(field + "_MASK") != mask or values.get(field + "_SHIFT") != low:
            fail(f"header: field {field} is not at bits of the document (mask 0x{mask:08X}, shift {low})")

if values.get("NUM_QP_ENTRIES") != NUM_QP_ENTRIES:
    fail("header: NUM_QP_ENTRIES")

# =============================================================================
# Address constants of the register block
# =============================================================================

rtl = {snake(name): int(value, 16)
       for name, value in RTL_ADDR.findall("\n".join(read(RTL)))}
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
