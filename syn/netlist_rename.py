#!/usr/bin/env python3
# =============================================================================
# netlist_rename.py : module renaming of a Yosys netlist for linking
# =============================================================================

"""Renames the modules of one synthesized netlist so that several netlists of
parts can be linked under one top without a module defined twice.

Usage: netlist_rename.py IN OUT PREFIX [OLD=NEW | OLD@INSTANCE=NEW ...]

OLD=NEW renames a module wherever it is defined or instantiated.
OLD@INSTANCE=NEW changes the type of the instances of OLD whose name
contains INSTANCE. Every other module defined in IN gets PREFIX in front of
its name, and cells defined elsewhere (library cells, macros, black boxes)
keep theirs. Each OLD@INSTANCE rule must match an instance, and no instance
of OLD may be left over, so that a part is never linked to the wrong
parameterization of its module.
"""

import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(", re.M)
INSTANCE = re.compile(r"^(\s+)(\\\S+|[A-Za-z_][\w$]*)(\s+)(\\\S+|[A-Za-z_][\w$]*)(\s*\()", re.M)


def plain(name):
    return name[1:] if name.startswith("\\") else name


def spelled(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else "\\" + name


def main():
    source, target, prefix = sys.argv[1:4]
    renames = {}
    retypes = []
    for rule in sys.argv[4:]:
        old, new = rule.split("=", 1)
        if "@" in old:
            old, instance = old.split("@", 1)
            retypes.append((old, instance, new))
        else:
            renames[old] = new

    try:
        text = open(source).read()
    except OSError:
        sys.exit("netlist_rename.py: no netlist %s" % source)
    defined = [plain(name) for name in MODULE.findall(text)]
    if not defined:
        sys.exit("netlist_rename.py: no module in %s" % source)
    for old in renames:
        if old not in defined and not any(old == rule[0] for rule in retypes):
            print("netlist_rename.py: note, %s is not defined in %s" % (old, source))
    names = {name: renames.get(name, prefix + name) for name in defined}
    names.update({old: new for old, new in renames.items() if old not in names})

    def module(match):
        return "module %s (" % spelled(names[plain(match.group(1))])

    matched = {rule: 0 for rule in retypes}
    left = {}

    def instance(match):
        indent, cell, space, name, tail = match.groups()
        cell_name = plain(cell)
        if cell_name in ("module", "input", "output", "inout", "wire", "reg", "assign"):
            return match.group(0)
        for rule in retypes:
            old, part, new = rule
            if cell_name == old and part in plain(name):
                matched[rule] += 1
                return indent + spelled(new) + space + name + tail
        if any(cell_name == rule[0] for rule in retypes):
            left[plain(name)] = cell_name
        if cell_name in names:
            return indent + spelled(names[cell_name]) + " " + name + tail
        return match.group(0)

    text = MODULE.sub(module, text)
    text = INSTANCE.sub(instance, text)
    for (old, part, new), count in matched.items():
        if count == 0:
            sys.exit("netlist_rename.py: no instance of %s matches %s in %s" % (old, part, source))
        print("netlist_rename.py: %d instances of %s at %s are %s" % (count, old, part, new))
    if left:
        sys.exit("netlist_rename.py: instances left without a part in %s: %s"
                 % (source, " ".join(sorted(left))))
    open(target, "w").write(text)


if __name__ == "__main__":
    main()
