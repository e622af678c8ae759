#!/usr/bin/env python3
"""Tests of the coverage lists that CI also runs in the simulator.

  simulator_runs.py OUT LIST ...

Their Verilator runs are their CI runs, except where Verilator does not check the
test in full: its sources hold 'or', within or [->N] in a property, which Verilator
accepts and does not check, or dv/known_issues.list names the test with @verilator
as failing under Verilator alone. Writes those test lines to OUT, names each test
and its reason on stdout, and exits 2 when a file list or source is missing.
A list named in FIRST_SEED_LISTS runs only the first seed of each test under
Verilator, but for the tests named in ALL_SEED_TESTS, so its other seeds go to OUT
as well. A test named in SIMULATOR_TESTS runs in the simulator alone, every seed.
"""
import os
import re
import sys

KNOWN = "dv/known_issues.list"
FORMS = {"or": r"\bor\b", "within": r"\bwithin\b", "[->N]": r"\[\s*->"}
PROPERTY = re.compile(r"\bproperty\b.*?\bendproperty\b|\b(?:assert|assume|cover)\s+property\b[^;]*;", re.S)
EVENT = re.compile(r"@\s*\((?:[^()]|\([^()]*\))*\)")


def sources(filelist, seen, folders):
    with open(filelist, encoding="utf-8") as listing:
        words = listing.read().split()
    for index, word in enumerate(words):
        if word == "-f":
            sources(words[index + 1], seen, folders)
        elif word.startswith("+incdir+"):
            folders.append(word[len("+incdir+"):])
        elif word.endswith((".sv", ".v")):
            seen.add(word)
    return seen


def included(path, folders):
    # Files pulled in by `include, found beside the file or in an include folder
    with open(path, encoding="utf-8", errors="replace") as source:
        names = re.findall(r'^\s*`include\s+"([^"]+)"', source.read(), re.M)
    found = []
    for name in names:
        places = [os.path.join(folder, name) for folder in [os.path.dirname(path), *folders]]
        place = next((place for place in places if os.path.exists(place)), None)
        if not place:
            raise OSError(f"{path}: include {name} not found")
        found += [place, *included(place, folders)]
    return found


def forms(path, cache={}):
    if path not in cache:
        with open(path, encoding="utf-8", errors="replace") as source:
            text = re.sub(r"//[^\n]*|/\*.*?\*/", "", source.read(), flags=re.S)
        found = set()
        for match in PROPERTY.finditer(text):
            body = EVENT.sub("", match.group(0))
            found |= {name for name, pattern in FORMS.items() if re.search(pattern, body)}
        cache[path] = found
    return cache[path]


def main():
    if len(sys.argv) < 3:
        raise SystemExit(__doc__)
    kept = []
    first_seed_lists = os.environ.get("FIRST_SEED_LISTS", "").split()
    all_seed_tests = os.environ.get("ALL_SEED_TESTS", "").split()
    simulator_tests = os.environ.get("SIMULATOR_TESTS", "").split()
    with open(KNOWN, encoding="utf-8") as listing:
        verilator_fails = {text.split()[0][:-len("@verilator")] for text in listing
                           if text.split() and text.split()[0].endswith("@verilator")}
    try:
        for listing in sys.argv[2:]:
            with open(listing, encoding="utf-8") as lines:
                for text in lines:
                    fields = text.split()
                    if len(fields) < 4 or fields[0].startswith("#"):
                        continue
                    folders = []
                    found = set()
                    for path in sorted(sources(fields[1], set(), folders)):
                        for each in [path, *included(path, folders)]:
                            found |= forms(each)
                    if fields[0] in verilator_fails:
                        found.add("fails under Verilator")
                    seeds = fields[3].split(",")
                    if fields[0] in simulator_tests:
                        found.add("simulator only")
                    if found:
                        kept.append(text)
                        print(f"{fields[0]}: {', '.join(sorted(found))}")
                    elif listing in first_seed_lists and fields[0] not in all_seed_tests and len(seeds) > 1:
                        kept.append(" ".join(fields[:3] + [",".join(seeds[1:])] + fields[4:]) + "\n")
                        print(f"{fields[0]}: seed{'s' * (len(seeds) > 2)} {','.join(seeds[1:])} in the simulator only")
    except OSError as error:
        print(f"error: {error}")
        return 2
    with open(sys.argv[1], "w", encoding="utf-8") as out:
        out.writelines(kept)
    return 0


if __name__ == "__main__":
    sys.exit(main())
