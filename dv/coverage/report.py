#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged Verilator coverage file."""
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


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as data:
        for text in data:
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def cover_bins(points):
    # Covergroup bins by group, coverpoint and bin, summed over instances
    bins = defaultdict(int)
    for point in points:
        if point.get("t") == "covergroup":
            group, coverpoint, name = point["h"].split(".")[-3:]
            bins[(group, coverpoint, name)] += point["count"]
    return bins


def declared_bins(path):
    # Bins as written in the cover point module, so that a bin missing from the data still counts
    declared = []
    group = coverpoint = None
    with open(path, encoding="utf-8") as source:
        for text in source:
            match = re.match(r"\s*covergroup\s+(\w+)", text)
            if match:
                group = match.group(1)
            match = re.match(r"\s*(\w+)\s*:\s*coverpoint\b", text)
            if match:
                coverpoint = match.group(1)
            match = re.match(r"\s*bins\s+(\w+)\s*=", text)
            if match and group and coverpoint:
                declared.append((group, coverpoint, match.group(1)))
    return declared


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


def read_exclusions(errors):
    # Path or glob, function or * for the whole file, and the reason
    exclusions = []
    with open(EXCLUSIONS, encoding="utf-8") as listing:
        for text in listing:
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            pattern, name, reason = text.split(maxsplit=2)
            paths = glob.glob(pattern)
            if not paths:
                errors.append(f"exclusion matches no file: {pattern}")
            for path in paths:
                lines = None if name == "*" else function_lines(path, name)
                if lines == set():
                    errors.append(f"exclusion not found: function {name} in {path}")
                label = reason.strip() if name == "*" else f"{name}: {reason.strip()}"
                exclusions.append((os.path.normpath(path), label, lines))
    return exclusions


def filelist_sources(path, seen=None):
    seen = set() if seen is None else seen
    if not os.path.exists(path):
        return seen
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
    return (f"{label:40} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total)}"
            f" {branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total)}")


def main():
    merged, runs = sys.argv[1], sys.argv[2]
    errors = []
    points = read_points(merged) if os.path.exists(merged) else []
    if not points:
        errors.append("no coverage data")

    # Every instance of a module adds to one set of points
    merged_points = defaultdict(lambda: [0, set()])
    for point in points:
        path = os.path.normpath(point.get("f", ""))
        if not path.startswith(RTL) or point.get("t") not in ("line", "branch"):
            continue
        first = int(point["l"])
        key = (path, first, point.get("n"), point.get("o"))
        merged_points[key][0] += point["count"]
        merged_points[key][1] |= line_set(point.get("S", ""), first)

    regions = defaultdict(list)
    for path, label, lines in read_exclusions(errors):
        regions[path].append((label, lines))
    for path in {key[0] for key in merged_points}:
        if os.path.exists(path):
            regions[path].append((SIMULATION_ONLY, simulation_only_lines(path)))

    # Decision arms are branches whatever type Verilator files them under
    lines = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    excluded = defaultdict(lambda: [0, 0])
    for (path, first, _, comment), (count, covered) in merged_points.items():
        is_branch = comment != "block"
        reason = next((label for label, region in regions[path] if region is None or first in region),
                      None)
        if reason:
            excluded[(path, reason)][is_branch] += 1
            continue
        for number in covered:
            lines[path][number] = lines[path].get(number, False) or count > 0
        if is_branch:
            branches[path][0] += count > 0
            branches[path][1] += 1

    print(f"{'File':40} {'Lines':>20} {'Branches':>20}")
    total = [0, 0, 0, 0]
    for path in sorted(set(lines) | set(branches)):
        figures = (sum(lines[path].values()), len(lines[path]), *branches[path])
        total = [a + b for a, b in zip(total, figures)]
        print(row(path, *figures))
    print(row("Total", *total))
    for label, hit, count in (("lines", total[0], total[1]), ("branches", total[2], total[3])):
        if not count or 100.0 * hit / count < TARGET:
            errors.append(f"{label} {percent(hit, count).strip()} below the {TARGET:.0f}% target")

    if excluded:
        print("\nExcluded points (line, branch):")
        for (path, reason), (line_count, branch_count) in sorted(excluded.items()):
            print(f"  {path} {line_count}, {branch_count}: {reason}")

    compiled = set()
    with open(runs, encoding="utf-8") as run_list:
        for filelist in {text.split()[2] for text in run_list if text.strip()}:
            filelist_sources(filelist, compiled)
    missing = sorted(filelist_sources(SHIPPED_FILELIST) - compiled)
    if missing:
        print(f"\nFiles of {SHIPPED_FILELIST} that no testbench compiles:")
        for path in missing:
            print(f"  {path}")

    # Cover points of the test plan: every declared bin must be hit
    hits = cover_bins(points)
    declared = declared_bins(COVER_POINTS)
    unknown = sorted(set(hits) - set(declared))
    missed = [key for key in declared if hits.get(key, 0) == 0]
    print(f"\nCover points: {len(declared) - len(missed)} of {len(declared)} bins hit")
    print(f"  {'Group':22} {'Coverpoint':12} {'Bin':22} {'Hits':>8}")
    for key in declared:
        print(f"  {key[0]:22} {key[1]:12} {key[2]:22} {hits.get(key, 0):>8}")
    for key in unknown:
        errors.append(f"cover point in the data but not in {COVER_POINTS}: {'.'.join(key)}")
    if not any(point.get("t") == "covergroup" for point in points):
        errors.append("no covergroup data")
    if missed:
        errors.append(f"{len(missed)} cover point bins never hit: "
                      + ", ".join(".".join(key) for key in missed))

    for error in errors:
        print(f"error: {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
