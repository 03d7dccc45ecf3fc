#!/usr/bin/env python3
# =============================================================================
# switch.py : put mutant lines behind a run-time switch in a copy
# =============================================================================
"""Usage: switch.py ROOT < rows

Each row on standard input is "id<TAB>file<TAB>line<TAB>old<TAB>new", with the
line number at which run.sh found the old text. Every row whose fault can be
written as a choice between two expressions is rewritten in ROOT, so that
the new text takes effect only when the bench runs with +MUTANT=<number of
the id>. The smallest parenthesized expression that holds the whole change is
switched, or else the right-hand side of an assignment. Lines that declare
constants or loops cannot be switched and are left for a copy of their own.
Prints "id switched" or "id plain" for every row. Only ever run on a copy.
"""

import re
import sys

PACKAGE = """package dy_mutant_pkg;
  function automatic int unsigned pick();
    int unsigned id;
    if (!$value$plusargs("MUTANT=%d", id)) id = 0;
    return id;
  endfunction
  int unsigned active = pick();
endpackage

"""
OPENERS = {")": "(", "]": "[", "}": "{"}


def top_level_has(text, marks):
    depth = 0
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char in marks:
            return True
    return False


def closing(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] in "([{":
            depth += 1
        elif text[index] in ")]}":
            depth -= 1
            if depth == 0:
                return index
    return -1


def switch(old, new, cond):
    if re.match(r"(localparam|parameter|genvar|typedef|for|end\b\s*$)", old):
        return None
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old), len(new)) - prefix
           and old[-1 - suffix] == new[-1 - suffix]):
        suffix += 1

    # Smallest parenthesized group around the change
    depth = 0
    for start in range(prefix - 1, -1, -1):
        if old[start] in ")]}":
            depth += 1
        elif old[start] in "([{":
            if depth > 0:
                depth -= 1
                continue
            if old[start] != "(":
                continue
            end_old = closing(old, start)
            end_new = closing(new, start)
            if end_old < len(old) - suffix or end_new < 0:
                continue
            if old[end_old:] != new[end_new:]:
                continue
            inner_old = old[start + 1:end_old]
            inner_new = new[start + 1:end_new]
            if re.search(r"\bfor\s*$", old[:start]):
                return None
            if top_level_has(inner_old, ";,") or top_level_has(inner_new, ";,"):
                return None
            return (old[:start + 1] + f"({cond}) ? ({inner_new}) : ({inner_old})"
                    + old[end_old:])

    # Right-hand side of an assignment
    match = re.match(r"(assign\s+)?([^=<>!]+?)\s*(<=|=)(?!=)\s*(.*);$", old)
    if not match:
        return None
    head = old[:match.start(4)]
    if not new.startswith(head) or not new.endswith(";") or prefix < len(head):
        return None
    rhs_old = match.group(4)
    rhs_new = new[len(head):-1]
    return f"{head}({cond}) ? ({rhs_new}) : ({rhs_old});"


def in_parameter_list(lines, index):
    """True when line index holds a connection of a #( ) parameter list"""
    for back in range(index - 1, -1, -1):
        text = lines[back].split("//")[0].rstrip()
        if re.search(r"#\s*\($", text):
            return True
        if re.search(r"(\)\s*\w+\s*\(|;)$", text):
            return False
    return False


def main():
    root = sys.argv[1]
    edits = {}
    for row in sys.stdin:
        ident, path, line, old, new = row.rstrip("\n").split("\t")
        number = int(ident.lstrip("M"))
        text = switch(old.strip(), new.strip(), f"dy_mutant_pkg::active == 32'd{number}")
        if text is None:
            print(f"{ident} plain")
            continue
        edits.setdefault(path, []).append((int(line), old.strip(), text, ident))

    for path, changes in edits.items():
        with open(f"{root}/{path}", encoding="utf-8") as handle:
            lines = handle.readlines()
        for line, old, text, ident in changes:
            current = lines[line - 1]
            # A parameter value must be constant, so it cannot be switched
            if current.strip() != old or in_parameter_list(lines, line - 1):
                print(f"{ident} plain")
                continue
            indent = current[:len(current) - len(current.lstrip())]
            lines[line - 1] = f"{indent}{text}\n"
            print(f"{ident} switched")
        with open(f"{root}/{path}", "w", encoding="utf-8") as handle:
            handle.writelines(lines)

    package = f"{root}/rtl/pkg/dy_pkg.sv"
    with open(package, encoding="utf-8") as handle:
        text = handle.read()
    with open(package, "w", encoding="utf-8") as handle:
        handle.write(PACKAGE + text)


if __name__ == "__main__":
    main()
