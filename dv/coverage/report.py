#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL.

  report.py MERGED RUNS OUT [SIMULATOR_LOG ...]

MERGED is the merged Verilator data, RUNS the run list of run_coverage.sh, OUT
the folder that gets the missed lines of each unit (OUT/missed/UNIT.txt), and
each SIMULATOR_LOG a log of a simulator run with the cover points bound in.
Exits 0 when every target is met, 1 when a target is missed and nothing else
is wrong, and 2 when the data are broken: a missing file or section, a line
that does not parse, or an exclusion that matches nothing.
"""
import glob
import os
import re
import sys
from collections import defaultdict

RTL = "rtl/"
SHIPPED_FILELIST = "rtl/wc_gptp.f"
EXCLUSIONS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "exclusions.list")
SIMULATION_ONLY = "simulation-only code (`ifndef SYNTHESIS)"
TARGET = 90.0
COVER_POINTS = "dv/coverage/wc_cover_points.sv"
UNITS = sorted((os.path.basename(path) for path in glob.glob("dv/unit/*")), key=len, reverse=True)


class Broken(Exception):
    pass


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("# SystemC::Coverage"):
                continue
            match = re.match(r"C '(.*)' (\d+)$", text)
            if not match:
                raise Broken(f"{path}:{number}: line not understood: {text[:80]!r}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def unit_of(path):
    if path.startswith("rtl/common/"):
        return "common"
    name = os.path.basename(path)[3:-3] if os.path.basename(path).startswith("wc_") else path
    return next((unit for unit in UNITS if name == unit or name.startswith(unit + "_")), name)


def declared_bins(path):
    # Bins as written in the WC_COVER_GROUP calls of the cover point module (name, sample
    # type, coverpoint, text, bins), with the value each one takes, and the ignore_bins
    # apart, since the specification never lets those values be seen
    declared, ignored = {}, {}
    group = coverpoint = None
    with open(path, encoding="utf-8") as source:
        for text in source:
            match = re.match(r"\s*`WC_COVER_GROUP\((\w+),\s*\w+,\s*(\w+),", text)
            if match:
                group, coverpoint = match.group(1) + "_cg", match.group(2)
            match = re.match(r"\s*(bins|ignore_bins)\s+(\w+)\s*=\s*\{\s*(\w+)\s*\}\s*;", text)
            if match and group and coverpoint:
                kind = declared if match.group(1) == "bins" else ignored
                kind[(group, coverpoint, match.group(2))] = match.group(3)
            elif re.match(r"\s*\w*bins\b", text):
                raise Broken(f"{path}: bin not understood: {text.strip()}")
    return declared, ignored


def simulator_hits(path, declared, ignored):
    # COVER_POINT lines give group, sampled value and count for one instance
    by_value = {(key[0], value): key for key, value in declared.items()}
    by_value.update({(key[0], value): key for key, value in ignored.items()})
    hits, outside, instances = defaultdict(int), 0, 0
    with open(path, encoding="utf-8", errors="replace") as log:
        for text in log:
            if text.startswith("COVER_POINTS "):
                instances += 1
            elif text.startswith("COVER_POINT "):
                words = text.split()
                if len(words) != 4 or not words[3].isdigit():
                    raise Broken(f"{path}: cover point line not understood: {text.strip()}")
                key = by_value.get((words[1], words[2]))
                if key:
                    hits[key] += int(words[3])
                else:
                    outside += int(words[3])
    if not instances:
        raise Broken(f"{path}: no cover point section (the run ended early or was run without them)")
    return hits, outside


def line_set(spec, first):
    # Verilator credits a point to its own line as well as to the lines it lists
    lines = {first}
    for part in spec.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def simulation_only_lines(path):
    # Body of `ifndef SYNTHESIS, and the `else or `elsif arms of `ifdef SYNTHESIS
    hidden = set()
    stack = []
    with open(path, encoding="utf-8", errors="replace") as source:
        for number, text in enumerate(source, 1):
            directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
            if directive:
                word, name = directive.groups()
                if word in ("ifdef", "ifndef"):
                    first_hidden = name == "SYNTHESIS" and word == "ifndef"
                    stack.append([name == "SYNTHESIS", first_hidden, first_hidden])
                elif word in ("elsif", "else") and stack and stack[-1][0]:
                    stack[-1][2] = not stack[-1][1]
                elif word == "endif" and stack:
                    stack.pop()
                hidden.add(number)
            elif any(entry[2] for entry in stack):
                hidden.add(number)
    return hidden


def function_lines(path, name):
    lines = set()
    start = None
    with open(path, encoding="utf-8", errors="replace") as source:
        for number, text in enumerate(source, 1):
            if start is None and re.match(rf"\s*function\b.*\b{name}\s*\(", text):
                start = number
            if start is not None:
                lines.add(number)
                if re.match(r"\s*endfunction\b", text):
                    return lines
    return set()


def arm_lines(path, anchor):
    # An arm is named by text that must stand on exactly one line of the file
    with open(path, encoding="utf-8", errors="replace") as source:
        found = {number for number, text in enumerate(source, 1) if anchor in text}
    return found if len(found) == 1 else set()


def read_exclusions():
    # Path or glob, then * for the whole file, a function name, or arm:TEXT, then the reason
    exclusions = []
    with open(EXCLUSIONS, encoding="utf-8") as listing:
        for text in listing:
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = text.split(maxsplit=2)
            if len(fields) < 3:
                raise Broken(f"exclusion without a reason: {text.strip()}")
            pattern, name, reason = fields
            paths = glob.glob(pattern)
            if not paths:
                raise Broken(f"exclusion matches no file: {pattern}")
            for path in paths:
                if name == "*":
                    lines = None
                elif name.startswith("arm:"):
                    lines = arm_lines(path, name[4:].replace("~", " "))
                else:
                    lines = function_lines(path, name)
                if lines == set():
                    raise Broken(f"exclusion not found once in {path}: {name}")
                label = reason.strip() if name == "*" else f"{name}: {reason.strip()}"
                exclusions.append((os.path.normpath(path), label, lines))
    return exclusions


def filelist_sources(path, seen=None):
    seen = set() if seen is None else seen
    if not os.path.exists(path):
        raise Broken(f"file list missing: {path}")
    with open(path, encoding="utf-8") as filelist:
        words = filelist.read().split()
    for index, word in enumerate(words):
        if word == "-f" and index + 1 < len(words):
            filelist_sources(words[index + 1], seen)
        elif word.endswith((".sv", ".v")):
            seen.add(os.path.normpath(word))
    return seen


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "     -"


def row(label, line_hit, line_total, branch_hit, branch_total):
    return (f"{label:40} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total)} {line_total - line_hit:>6}"
            f" {branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total)} {branch_total - branch_hit:>6}")


def header(label):
    return f"{label:40} {'Lines':>14} {'':6} {'missed':>6} {'Branches':>14} {'':6} {'missed':>6}"


def report(merged, runs, out, logs):
    missed_targets = []
    points = read_points(merged)
    if not points:
        raise Broken("no coverage data")
    shipped = filelist_sources(SHIPPED_FILELIST)

    # Every instance of a module adds to one set of points
    merged_points = defaultdict(lambda: [0, set()])
    for point in points:
        path = os.path.normpath(point.get("f", ""))
        if path not in shipped or point.get("t") not in ("line", "branch"):
            continue
        first = int(point["l"])
        key = (path, first, point.get("n"), point.get("o"))
        merged_points[key][0] += point["count"]
        merged_points[key][1] |= line_set(point.get("S", ""), first)

    regions = defaultdict(list)
    for path, label, lines in read_exclusions():
        regions[path].append((label, lines))
    for path in {key[0] for key in merged_points}:
        regions[path].append((SIMULATION_ONLY, simulation_only_lines(path)))

    # Decision arms are branches whatever type Verilator files them under
    lines = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    missed_arms = defaultdict(list)
    excluded = defaultdict(lambda: [0, 0])
    used = set()
    for (path, first, _, comment), (count, covered) in sorted(merged_points.items()):
        is_branch = comment != "block"
        reason = next((label for label, region in regions[path] if region is None or first in region), None)
        if reason:
            excluded[(path, reason)][is_branch] += 1
            used.add((path, reason))
            continue
        for number in covered:
            lines[path][number] = lines[path].get(number, False) or count > 0
        if is_branch:
            branches[path][0] += count > 0
            branches[path][1] += 1
            if not count:
                missed_arms[path].append((first, comment))

    print(header("File"))
    figures = {}
    for path in sorted(set(lines) | set(branches)):
        figures[path] = (sum(lines[path].values()), len(lines[path]), *branches[path])
        print(row(path, *figures[path]))

    # Units, and the missed lines and arms of each in a file of its own
    print()
    print(header("Unit"))
    os.makedirs(os.path.join(out, "missed"), exist_ok=True)
    for old in glob.glob(os.path.join(out, "missed", "*.txt")):
        os.remove(old)
    total = [0, 0, 0, 0]
    for unit in sorted({unit_of(path) for path in figures}):
        paths = sorted(path for path in figures if unit_of(path) == unit)
        sums = [sum(figures[path][index] for path in paths) for index in range(4)]
        total = [a + b for a, b in zip(total, sums)]
        print(row(unit, *sums))
        with open(os.path.join(out, "missed", f"{unit}.txt"), "w", encoding="utf-8") as listing:
            for path in paths:
                with open(path, encoding="utf-8", errors="replace") as source:
                    text = source.read().splitlines()
                arms = defaultdict(list)
                for first, comment in missed_arms[path]:
                    arms[first].append(comment)
                for number in sorted(set(n for n, hit in lines[path].items() if not hit) | set(arms)):
                    kind = f"branch {','.join(arms[number])}" if number in arms else "line"
                    listing.write(f"{path}:{number}: {kind:16} {text[number - 1].strip() if number <= len(text) else ''}\n")
    print(row("Total", *total))
    print(f"Missed lines and branches of each unit: {os.path.join(out, 'missed', 'UNIT.txt')}")
    for label, hit, count in (("lines", total[0], total[1]), ("branches", total[2], total[3])):
        if not count or 100.0 * hit / count < TARGET:
            missed_targets.append(f"{label} {percent(hit, count).strip()} below the {TARGET:.0f}% target")

    print("\nExcluded points (line, branch):")
    for (path, reason), (line_count, branch_count) in sorted(excluded.items()):
        print(f"  {path} {line_count}, {branch_count}: {reason}")
    for path, label, region in ((p, l, r) for p, entries in regions.items() for l, r in entries):
        if label != SIMULATION_ONLY and (path, label) not in used and path in shipped:
            print(f"  {path} 0, 0: {label}")

    compiled = set()
    with open(runs, encoding="utf-8") as run_list:
        for filelist in {text.split()[2] for text in run_list if text.strip()}:
            filelist_sources(filelist, compiled)
    missing = sorted(path for path in shipped - compiled if path.startswith(RTL))
    if missing:
        print(f"\nFiles of {SHIPPED_FILELIST} that no testbench compiles:")
        for path in missing:
            print(f"  {path}")

    # Cover points of the test plan: every declared bin must be hit in one tool or the other
    declared, ignored = declared_bins(COVER_POINTS)
    verilated = defaultdict(int)
    for point in points:
        if point.get("t") == "covergroup":
            key = tuple(point["h"].split(".")[-3:])
            if key not in declared and key not in ignored:
                raise Broken(f"cover point in the data but not in {COVER_POINTS}: {'.'.join(key)}")
            verilated[key] += point["count"]
    if not verilated:
        raise Broken("no covergroup data from the Verilator runs")
    simulated = defaultdict(int)
    for log in logs:
        hits, outside = simulator_hits(log, declared, ignored)
        print(f"\nCover point samples in {log}: {sum(hits.values())} in bins, {outside} outside every bin")
        for key, count in hits.items():
            simulated[key] += count
    missed = [key for key in declared if verilated[key] + simulated[key] == 0]
    print(f"\nCover points: {len(declared) - len(missed)} of {len(declared)} bins hit")
    print(f"  {'Group':18} {'Coverpoint':12} {'Bin':22} {'Verilator':>10} {'Simulator':>10}")
    for key in declared:
        print(f"  {key[0]:18} {key[1]:12} {key[2]:22} {verilated[key]:>10} {simulated[key]:>10}")
    for key in ignored:
        print(f"  {key[0]:18} {key[1]:12} {key[2]:22} {verilated[key]:>10} {simulated[key]:>10}  ignore_bins")
    for key in missed:
        print(f"bin not hit: {'.'.join(key)}")
    for key in ignored:
        if verilated[key] + simulated[key]:
            missed_targets.append(f"ignore_bins {'.'.join(key)} was seen, which the specification rules out")
    if missed:
        missed_targets.append(f"{len(missed)} of {len(declared)} cover point bins not hit")
    return missed_targets


def main():
    if len(sys.argv) < 4:
        raise SystemExit(__doc__)
    merged, runs, out, logs = sys.argv[1], sys.argv[2], sys.argv[3], sys.argv[4:]
    try:
        for path in [merged, runs, *logs]:
            if not os.path.exists(path):
                raise Broken(f"missing: {path}")
        missed_targets = report(merged, runs, out, logs)
    except Broken as error:
        print(f"error: {error}")
        return 2
    for text in missed_targets:
        print(f"target missed: {text}")
    return 1 if missed_targets else 0


if __name__ == "__main__":
    sys.exit(main())
