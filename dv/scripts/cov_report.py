#!/usr/bin/env python3
# =============================================================================
# cov_report.py : empty covergroup bins of a Verilator coverage file
# =============================================================================
"""Usage: cov_report.py COVERAGE_DAT

Prints the bins of every covergroup, how many were hit and the names of the
empty ones. Fails when the file holds no covergroup bin or a line cannot be
read.
"""

import re
import sys
from collections import OrderedDict

LINE = re.compile(r"^C '(.*)' (\d+)$")


def fields(key):
    out = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            out[name] = value
    return out


def natural(name):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", name)]


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    groups = OrderedDict()
    with open(sys.argv[1], encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = LINE.match(line)
            if not match:
                sys.exit(f"{sys.argv[1]}:{number}: unreadable line")
            item = fields(match.group(1))
            if item.get("t") != "covergroup":
                continue
            # Hierarchical bin name: group.point.bin or group.cross.bin_x_bin
            name = item.get("h", "")
            group, _, rest = name.partition(".")
            group = re.sub(r"^__vlAnonCG_", "", group)
            point, _, bin_name = rest.partition(".")
            bins = groups.setdefault(group, OrderedDict()).setdefault(point, OrderedDict())
            bins[bin_name] = bins.get(bin_name, 0) + int(match.group(2))

    if not groups:
        sys.exit(f"{sys.argv[1]}: no covergroup bins")
    total = 0
    empty = 0
    for group, points in groups.items():
        for point, bins in points.items():
            missing = sorted((name for name, count in bins.items() if count == 0), key=natural)
            total += len(bins)
            empty += len(missing)
            print(f"{group}.{point}: {len(bins) - len(missing)} of {len(bins)} bins hit")
            if missing:
                print("  empty: " + " ".join(missing))
    print(f"covergroups: {total - empty} of {total} bins hit, {empty} empty")


if __name__ == "__main__":
    main()
