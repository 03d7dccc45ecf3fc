#!/usr/bin/env python3
# =============================================================================
# cov_report.py : RTL line, branch and covergroup coverage report
# =============================================================================
"""Usage: cov_report.py [--exclusions FILE] [--issues FILE] [--out DIR]
                     [--target PERCENT] [--bins-only] MERGED_DAT
"""

import argparse
import re
import shlex
import subprocess
import sys
from collections import OrderedDict, defaultdict
from pathlib import Path

LINE = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)")
METRICS = ("line", "branch")

problems = []


def problem(text):
    problems.append(text)
    print(f"ERROR: {text}")


def fields(key):
    out = OrderedDict()
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            out[name] = value
    return out


# Only * is a wildcard, so bin names such as mode[34] match as written
def matches(pattern, name):
    return re.fullmatch(".*".join(re.escape(part) for part in pattern.split("*")), name) is not None


def natural(name):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", name)]


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = LINE.match(line)
            if not match:
                sys.exit(f"{path}:{number}: unreadable line")
            points.append((fields(match.group(1)), int(match.group(2))))
    return points


# =============================================================================
# Exclusions and listed shortfalls
# =============================================================================

class Rule:
    def __init__(self, where, number, scope, match, point, reason):
        self.where = f"{where}:{number}"
        self.scope = scope
        self.match = match
        self.point = point
        self.reason = reason
        self.used = 0


def read_rules(path):
    rules = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        try:
            words = shlex.split(text)
        except ValueError as error:
            sys.exit(f"{path}:{number}: {error}")
        point = ""
        if len(words) > 2 and words[2].startswith("point="):
            point = words.pop(2)[len("point="):]
        if len(words) < 3:
            sys.exit(f"{path}:{number}: a rule needs a scope, a match and a reason")
        rules.append(Rule(path, number, words[0], words[1], point, " ".join(words[2:])))
    return rules


def read_issues(path):
    issues = {}
    if not path:
        return issues
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        words = text.split(None, 2)
        if len(words) < 3:
            sys.exit(f"{path}:{number}: an entry needs a scope, a metric and a reason")
        issues[(words[0], words[1])] = words[2]
    return issues


# Lines between `ifndef SYNTHESIS and its `else or `endif, 1-based
def simulation_lines(path, cache={}):
    if path in cache:
        return cache[path]
    lines = set()
    stack = []
    for number, text in enumerate(Path(path).read_text(encoding="latin-1").splitlines(), 1):
        word = text.strip().split()
        if word and word[0] in ("`ifdef", "`ifndef"):
            stack.append(word[0] == "`ifndef" and len(word) > 1 and word[1] == "SYNTHESIS")
        elif word and word[0] == "`else" and stack:
            stack[-1] = False
        elif word and word[0] == "`endif" and stack:
            stack.pop()
        elif any(stack):
            lines.add(number)
    cache[path] = lines
    return lines


# Lines of one function, from its header to endfunction
def function_lines(path, name, cache={}):
    if (path, name) in cache:
        return cache[(path, name)]
    lines = set()
    header = re.compile(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(")
    inside = False
    for number, text in enumerate(Path(path).read_text(encoding="latin-1").splitlines(), 1):
        if not inside and header.search(text):
            inside = True
        if inside:
            lines.add(number)
            if re.search(r"\bendfunction\b", text):
                inside = False
    cache[(path, name)] = lines
    return lines


def source_line(path, number, cache={}):
    if path not in cache:
        cache[path] = Path(path).read_text(encoding="latin-1").splitlines()
    lines = cache[path]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def span(point):
    lines = set()
    for part in point.get("S", point["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# A branch that ends in a return, such as "if (x) return y;" or a case item
# "2: return y;"
def ends_in_return(point):
    if point.get("o") not in ("if", "elsif", "else", "case"):
        return False
    path = point["f"]
    header = int(point["l"])
    statements = []
    for number in sorted(span(point) | {header}):
        text = source_line(path, number).split("//")[0].strip()
        if number == header:
            text = re.sub(r"^(end\s+)?(else\s+)?(if\s*\(.*\)|else|[^:?]+:)\s*", "", text)
        text = re.sub(r"^(begin|end)\b\s*", "", text)
        if text:
            statements.append(text)
    return bool(statements) and re.match(r"return\b", statements[-1]) is not None


def source_rule(rules, point):
    path = point["f"]
    for rule in rules:
        if rule.scope == "covergroup" or not matches(rule.scope, path):
            continue
        if rule.point and rule.point != point.get("o"):
            continue
        if rule.match == "SYNTHESIS":
            if int(point["l"]) in simulation_lines(path):
                return rule
        elif rule.match == "RETURN":
            if ends_in_return(point):
                return rule
        elif rule.match.startswith("function="):
            if int(point["l"]) in function_lines(path, rule.match[len("function="):]):
                return rule
        elif rule.match in source_line(path, int(point["l"])):
            return rule
    return None


# =============================================================================
# Line and branch points
# =============================================================================

# Points of one source position are summed over instances, parameter sets,
# variants and benches, so the hierarchy and the module page are dropped
def merge_rtl(points):
    merged = OrderedDict()
    for item, count in points:
        if item.get("t") not in METRICS or not item.get("f", "").startswith("rtl/"):
            continue
        key = (item["f"], int(item["l"]), int(item.get("n", 0)), item["t"], item.get("o", ""))
        if key in merged:
            merged[key][1] += count
        else:
            merged[key] = [item, count]
    return merged


def unit_of(path):
    parts = path.split("/")
    return "/".join(parts[:2]) if len(parts) > 2 else parts[0]


def write_dat(path, entries):
    with open(path, "w", encoding="latin-1") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for item, count in entries:
            keep = OrderedDict((name, value) for name, value in item.items() if name != "h")
            keep["page"] = f"v_{item['t']}/{unit_of(item['f'])}"
            keep["h"] = unit_of(item["f"])
            key = "".join(f"\x01{name}\x02{value}" for name, value in keep.items())
            handle.write(f"C '{key}' {count}\n")


# Figures of one filtered file, as verilator_coverage prints them
def tool_summary(path):
    result = subprocess.run(["verilator_coverage", str(path)], capture_output=True, text=True)
    figures = {}
    for text in result.stdout.splitlines():
        match = SUMMARY.match(text)
        if match:
            figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    if result.returncode != 0 or set(figures) != set(METRICS):
        sys.exit(f"verilator_coverage {path}: no line and branch summary\n{result.stdout}{result.stderr}")
    return figures


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report_rtl(points, rules, issues, out, target):
    merged = merge_rtl(points)
    if not merged:
        problem("no line or branch point of rtl/ in the coverage file")
        return

    units = defaultdict(list)
    excluded = defaultdict(int)
    uncovered = defaultdict(list)
    for key, (item, count) in merged.items():
        rule = source_rule(rules, item)
        if rule is not None:
            rule.used += 1
            excluded[unit_of(item["f"])] += 1
            if count and rule.match != "SYNTHESIS":
                problem(f"excluded point {item['f']}:{item['l']} {item.get('o', '')} was hit "
                        f"{count} times, so the exclusion at {rule.where} is wrong")
            continue
        units[unit_of(item["f"])].append((item, count))
        if count == 0:
            uncovered[unit_of(item["f"])].append(item)

    for rule in rules:
        if rule.scope == "covergroup":
            continue
        if rule.used == 0:
            problem(f"exclusion at {rule.where} matches no point")
        else:
            print(f"exclusion at {rule.where}: {rule.used} points, {rule.reason}")

    out.mkdir(parents=True, exist_ok=True)
    every = []
    rows = []
    for unit in sorted(units):
        every += units[unit]
        path = out / f"{unit.replace('/', '_')}.dat"
        write_dat(path, units[unit])
        rows.append((unit, tool_summary(path), excluded[unit]))
    write_dat(out / "rtl.dat", every)
    total = tool_summary(out / "rtl.dat")
    annotate = subprocess.run(["verilator_coverage", "--annotate", str(out / "annotate"),
                               "--annotate-min", "1", str(out / "rtl.dat")],
                              capture_output=True, text=True)
    if annotate.returncode != 0:
        problem(f"verilator_coverage --annotate failed\n{annotate.stderr}")

    # The tool's counts must be the points kept here
    for metric in METRICS:
        kept = [count for item, count in every if item["t"] == metric]
        if total[metric] != (sum(1 for count in kept if count), len(kept)):
            problem(f"verilator_coverage counts {total[metric]} {metric} points, "
                    f"the filter kept {len(kept)}")

    print(f"{'unit':<16}{'lines':>22}{'branches':>22}{'excluded':>10}")
    for unit, figures, skipped in rows + [("total", total, sum(excluded.values()))]:
        cells = [f"{hit}/{all_} {percent(hit, all_):6.2f} %" for hit, all_ in
                 (figures[metric] for metric in METRICS)]
        below = [metric for metric in METRICS if percent(*figures[metric]) < target]
        mark = f"  below {target:g} %" if below else ""
        print(f"{unit:<16}{cells[0]:>22}{cells[1]:>22}{skipped:>10}{mark}")

    with open(out / "uncovered.txt", "w") as handle:
        for unit in sorted(uncovered):
            for item in sorted(uncovered[unit], key=lambda i: (i["f"], int(i["l"]), int(i.get("n", 0)))):
                text = source_line(item["f"], int(item["l"])).strip()
                handle.write(f"{item['f']}:{item['l']}: {item['t']} {item.get('o', '')}: {text}\n")
    print(f"uncovered points: {out / 'uncovered.txt'}, annotated sources: {out / 'annotate'}")

    for metric in METRICS:
        check_target("total", metric, percent(*total[metric]), target, issues)


def check_target(scope, metric, figure, target, issues):
    listed = issues.get((scope, metric))
    if figure >= target:
        if listed:
            print(f"NOTE: {scope} {metric} coverage {figure:.2f} % meets {target:g} %, "
                  f"so its entry can leave the issues list")
        return
    if listed:
        print(f"KNOWN: {scope} {metric} coverage {figure:.2f} % is below {target:g} %: {listed}")
    else:
        problem(f"{scope} {metric} coverage {figure:.2f} % is below {target:g} %")


# =============================================================================
# Covergroup bins
# =============================================================================

def report_bins(points, rules, issues):
    groups = OrderedDict()
    for item, count in points:
        if item.get("t") != "covergroup":
            continue
        # Hierarchical bin name: group.point.bin or group.cross.bin_x_bin
        name = item.get("h", "")
        group, _, rest = name.partition(".")
        group = re.sub(r"^__vlAnonCG_", "", group)
        point, _, bin_name = rest.partition(".")
        bins = groups.setdefault(group, OrderedDict()).setdefault(point, OrderedDict())
        bins[bin_name] = bins.get(bin_name, 0) + count
    if not groups:
        problem("no covergroup bin in the coverage file")
        return

    bin_rules = [rule for rule in rules if rule.scope == "covergroup"]
    total = 0
    empty = 0
    skipped = 0
    for group, cover_points in groups.items():
        for point, bins in cover_points.items():
            missing = []
            size = 0
            for name in sorted(bins, key=natural):
                full = f"{group}.{point}.{name}"
                rule = next((rule for rule in bin_rules if matches(rule.match, full)), None)
                if rule is None:
                    size += 1
                    if bins[name] == 0:
                        missing.append(name)
                    continue
                rule.used += 1
                skipped += 1
                if bins[name]:
                    problem(f"excluded bin {full} was hit {bins[name]} times, "
                            f"so the exclusion at {rule.where} is wrong")
            total += size
            empty += len(missing)
            print(f"{group}.{point}: {size - len(missing)} of {size} bins hit")
            if missing:
                print("  empty: " + " ".join(missing))
    for rule in bin_rules:
        if rule.used == 0:
            problem(f"exclusion at {rule.where} matches no bin")
    print(f"covergroups: {total - empty} of {total} bins hit, {empty} empty, {skipped} excluded")
    check_target("covergroups", "bins", percent(total - empty, total), 100.0, issues)


def main():
    parser = argparse.ArgumentParser(usage=__doc__.split(": ", 1)[1])
    parser.add_argument("dat")
    parser.add_argument("--exclusions")
    parser.add_argument("--issues")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--bins-only", action="store_true")
    options = parser.parse_args()

    points = read_points(options.dat)
    rules = read_rules(options.exclusions) if options.exclusions else []
    issues = read_issues(options.issues)
    if not options.bins_only:
        report_rtl(points, rules, issues, Path(options.out), options.target)
    report_bins(points, rules, issues)
    if problems:
        sys.exit(f"coverage: {len(problems)} errors")


if __name__ == "__main__":
    main()
