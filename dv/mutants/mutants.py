#!/usr/bin/env python3
"""Deliberate one-line RTL faults: draw them into the table, or run them.

  mutants.py draw UNIT:COUNT[:FILE] ...   adds rows for the named units to mutants.tsv,
                                   drawn only from FILE when it is given
      --since REF                  draws only from lines added since the git commit REF
      --first-id N                 numbers the new rows from mN up, if that is above the table
  mutants.py run [--record] [ID ...]  applies each row to a copy and runs its tests, the
                                   test that killed the row last time first (kills.tsv,
                                   committed so that a clean clone has it too);
                                   --record writes this run's kills into kills.tsv

The faults are deliberate test bugs. They are applied to a copy of the tree,
never to the product files. Each test is elaborated with the options of its
own run (random start module, parameters, defines, plusargs) before it runs,
and a test that does not build that way is skipped, never counted as a kill.
A run whose log says the simulator refused the design is skipped the same
way. A survivor named in proofs.tsv counts only when
its equivalence proof, rerun here on the module that holds the line, passes
against the unmutated RTL; a proof that fails, gives no answer or times out
fails the row. A survivor named in waivers.tsv is reported as waived on its
reason alone, and at most two rows may be waived.
"""
import csv
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
PROOFS = ROOT / "dv/mutants/proofs.tsv"
KILLS = ROOT / "dv/mutants/kills.tsv"
PROOF_SECONDS = 300
# RAM macros are kept as black boxes in a proof and compared at their pins
MACROS = "rtl/macro_models.f"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
SEED_TEXT = "whitecap-mutants"

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("plus_to_minus", r"(?<=[\w)\]] )\+(?= [\w(])", "-"),
    ("minus_to_plus", r"(?<=[\w)\]] )-(?= [\w(])", "+"),
    ("lt_to_le", r"(?<=[\w)\]] )<(?= [\w(])", "<="),
    ("gt_to_ge", r"(?<=[\w)\]] )>(?= [\w(])", ">="),
    ("bitand_to_or", r"(?<=[\w)\]] )&(?= [\w(~])", "|"),
    ("bitor_to_and", r"(?<=[\w)\]] )\|(?= [\w(~])", "&"),
    ("drop_not", r"!(?=[\w(])", ""),
]

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|busy|pending|full|empty|last|enable|up)\b|_valid|_ready|state")


def rtl_files(unit):
    units = {
        "port_rx": ["rtl/port/wc_port_rx*.sv"],
        "port_tx": ["rtl/port/wc_port_tx*.sv"],
        "lclk": ["rtl/core/wc_lclk.sv"],
        "common": ["rtl/common/*.sv"],
    }
    patterns = units.get(unit, [f"rtl/core/wc_{unit}*.sv"])
    files = []
    for pattern in patterns:
        files += sorted(ROOT.glob(pattern))
    return files


def added_lines(path, since):
    diff = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def candidates(unit, since=None):
    rows = []
    for path in rtl_files(unit):
        added = added_lines(path, since) if since else None
        in_assert = False
        in_checker = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            stripped = code.strip()
            # Simulation-only code runs to its `endif, whatever its statements
            if "`ifndef SYNTHESIS" in code:
                in_checker = True
            if in_checker:
                in_checker = "`endif" not in code
                continue
            if re.search(r"\b(assert|assume|cover)\b|\bproperty\b", code):
                in_assert = True
            if in_assert:
                if re.search(r"endproperty|;\s*$|`endif", code):
                    in_assert = stripped.startswith("property")
                continue
            if not stripped or stripped.startswith(("import", "localparam", "parameter", "typedef", "module", "input", "output", "logic", "`")):
                continue
            if added is not None and number not in added:
                continue
            for name, pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    new = text.replace(code, re.sub(pattern, replacement, code, count=1), 1)
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    rows.append((path.relative_to(ROOT).as_posix(), number, kind, name, text, new))
                    break
    return rows


def shuffled(lines):
    # shuf with a fixed random source, so the draw can be repeated
    seed = subprocess.run(["bash", "-c", f"openssl enc -aes-256-ctr -pass pass:{SEED_TEXT} -nosalt </dev/zero 2>/dev/null | head -c 1048576"],
                          capture_output=True).stdout
    source = ROOT / "build/mutants/random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(seed)
    out = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines) + "\n",
                         capture_output=True, text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def unit_test(unit):
    listing = f"dv/unit/{unit}/tests.list"
    if not (ROOT / listing).exists():
        raise SystemExit(f"no test list for {unit}")
    return listing


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t"))


def read_waivers():
    if not WAIVERS.exists():
        return {}
    with WAIVERS.open() as handle:
        rows = csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t")
        return {r["id"]: r["reason"] for r in rows}


def read_kills():
    if not KILLS.exists():
        return {}
    with KILLS.open() as handle:
        rows = csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t")
        return {r["id"]: r["test"] for r in rows}


def write_kills(kills):
    with KILLS.open("w") as handle:
        handle.write("# Generated by dv/mutants/mutants.py run --record (make mutants): the test that killed each row,"
                     " which the next run tries first\n")
        handle.write("id\ttest\n")
        for row_id, test in sorted(kills.items(), key=lambda item: int(item[0][1:])):
            handle.write(f"{row_id}\t{test}\n")


def read_proofs():
    if not PROOFS.exists():
        return {}
    with PROOFS.open() as handle:
        rows = csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t")
        return {r["id"]: r for r in rows}


def prove(row, proof):
    copy = ROOT / "build/mutants" / row["id"]
    command = ["tools/equiv.sh", proof["top"], proof["clock"], proof["reset"], str(copy / "proof"),
               str(ROOT), str(copy)] + proof["files"].split()
    # The proof runs in a session of its own, so a time-out ends its children too
    process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               env={**os.environ, "EQUIV_WALL": str(PROOF_SECONDS), "EQUIV_MACROS": MACROS},
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=PROOF_SECONDS + 180)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return False, f"no answer in {PROOF_SECONDS + 180} s"
    lines = output.strip().splitlines() or ["no output"]
    return process.returncode == 0, lines[-1]


def write_table(rows):
    with TABLE.open("w") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults, applied only to a copy of the tree.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(requests):
    since = None
    first_id = 0
    while requests and requests[0].startswith("--"):
        option, value = requests[0], requests[1]
        requests = requests[2:]
        if option == "--since":
            since = value
        elif option == "--first-id":
            first_id = int(value)
        else:
            raise SystemExit(f"unknown option {option}")
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    next_id = max([int(r["id"][1:]) for r in rows] + [first_id - 1, 0]) + 1
    # Half of the faults go into control logic: an odd share takes its extra
    # fault from control and data in turn
    extra_control = True
    for request in requests:
        unit, count, *only = request.split(":")
        count = int(count)
        pool = [c for c in candidates(unit, since)
                if (c[0], str(c[1])) not in taken and (not only or c[0] == only[0])]
        keyed = {f"{c[0]}:{c[1]}": c for c in pool}
        order = [keyed[k] for k in shuffled(sorted(keyed))]
        control_count = count // 2 + (count % 2 if extra_control else 0)
        if count % 2:
            extra_control = not extra_control
        control = [c for c in order if c[2] == "control"][:control_count]
        data = [c for c in order if c[2] == "data"][: count - len(control)]
        test = unit_test(unit)
        for path, number, kind, name, old, new in control + data:
            rows.append({"id": f"m{next_id:02d}", "unit": unit, "file": path, "line": str(number), "kind": kind,
                         "operator": name, "old": old.strip(), "new": new.strip(), "test": test})
            next_id += 1
    write_table(rows)


# Simulator CPU seconds, test runs and tests that did not build of each row, for the closing lines
spent = {}
ran = {}
unbuilt = {}


def run_one(row, proof=None, killer=None):
    copy = ROOT / "build/mutants" / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv", "tools"):
        shutil.copytree(ROOT / folder, copy / folder, ignore=shutil.ignore_patterns("build"))
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "line gone", ""
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    # One seed of every test in the unit's list
    # A test listed as a known issue fails without any fault, so it kills nothing
    known = set()
    if (ROOT / "dv/known_issues.list").exists():
        known = {l.split()[0] for l in (ROOT / "dv/known_issues.list").read_text().splitlines()
                 if l.split() and not l.startswith("#")}
    tests = []
    for line in (copy / row["test"]).read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#") and fields[0] not in known:
            fields[3] = fields[3].split(",")[0]
            tests.append(" ".join(fields))
    # The test that killed the row last time goes first, since most rows die on it again
    tests.sort(key=lambda test: test.split()[0] != killer)
    (copy / "mutant_tests.list").write_text("\n".join(tests) + "\n")

    # An equivalent copy cannot fail a test, so a row with a proof tries the proof before the
    # tests, and runs them only when the proof does not pass
    verdict = ""
    if proof:
        start = time.monotonic()
        proved, verdict = prove(row, proof)
        verdict = f"in {time.monotonic() - start:.0f} s, {verdict}"
        if proved:
            return row, "proved", verdict
    # Tests run one at a time and the first failure ends the mutant, since the rest of the
    # list cannot change the outcome. The parallelism is across mutants instead.
    # Each test is elaborated first with the words its run passes to the simulator, so a build
    # error that only its own options raise is never taken for a failed check. Tests that
    # share those words share one build check.
    built = {}
    for test in tests:
        name, filelist, top, seed, *flags = test.split()
        options = [f"+{word}" if word.startswith("cases=") else word for word in flags]
        key = (filelist, top, seed, *options)
        if key not in built:
            log = f"build_check_{len(built)}.log"
            built[key] = subprocess.run(["tools/sim_build.sh", filelist, top, seed, log, *options], cwd=copy,
                                        capture_output=True).returncode == 0
        if not built[key]:
            unbuilt.setdefault(row["id"], []).append(name)
            continue
        result = subprocess.run(["dv/run_tests.sh"], cwd=copy, capture_output=True, text=True,
                                env={**os.environ, "TEST_LIST": "mutant_tests.list", "BUILD_DIR": "build",
                                     "JOBS": "1", "TESTS": name, "COVER_POINT_RUNS": ""})
        spent[row["id"]] = spent.get(row["id"], 0) + sum(int(word[4:-1]) for word in result.stdout.split()
                                                        if re.fullmatch(r"cpu=\d+s", word))
        ran[row["id"]] = ran.get(row["id"], 0) + 1
        # A run whose design was refused never ran its checks
        run_log = copy / "build/test" / f"{name}.s{seed}.log"
        log_lines = run_log.read_text(errors="replace").splitlines() if run_log.exists() else []
        if any(line.startswith("BUILD FAILED") for line in log_lines):
            unbuilt.setdefault(row["id"], []).append(name)
            built[key] = False
            continue
        if any(line.startswith("FAIL") for line in result.stdout.splitlines()):
            return row, "killed", name
        if not any(line.startswith("PASS") for line in result.stdout.splitlines()):
            return row, "not run", name
    if not any(built.values()):
        return row, "does not build", ""
    return row, "survived", verdict


def run(ids):
    from concurrent.futures import ThreadPoolExecutor
    record = "--record" in ids
    ids = [i for i in ids if i != "--record"]
    rows = [r for r in read_table() if not ids or r["id"] in ids]
    if not rows:
        print("no mutant in the table")
        print("0 passed, 1 failed")
        return 1
    waivers = read_waivers()
    proofs = read_proofs()
    kills = read_kills()
    passed = failed = 0
    if len(waivers) > 2:
        print(f"{len(waivers)} waivers, at most two are allowed")
        failed += 1
    for both in sorted(set(waivers) & set(proofs)):
        print(f"{both}: both waived and given a proof")
        failed += 1
    # Survivors run their whole list or a proof, so they start first and the short kills fill
    # the cores behind them
    rows.sort(key=lambda r: r["id"] not in proofs and r["id"] not in waivers)
    workers = int(os.environ.get("JOBS", 0)) or os.cpu_count() or 2
    with ThreadPoolExecutor(workers) as pool:
        for row, outcome, test in pool.map(lambda r: run_one(r, proofs.get(r["id"]), kills.get(r["id"])), rows):
            kills.pop(row["id"], None)
            for name in unbuilt.get(row["id"], []):
                print(f"{row['id']}: does not build in {name}")
            if outcome == "killed":
                passed += 1
                kills[row["id"]] = test
                print(f"{row['id']}: killed by {test} in test run {ran[row['id']]}, "
                      f"{spent[row['id']]} CPU s", flush=True)
            elif outcome == "proved":
                passed += 1
                print(f"{row['id']}: proved equivalent {test}")
            elif outcome == "survived" and row["id"] in proofs:
                failed += 1
                print(f"{row['id']}: SURVIVED, PROOF FAILED {test}")
            elif outcome == "survived" and row["id"] in waivers:
                passed += 1
                print(f"{row['id']}: waived, {waivers[row['id']]}")
            else:
                # A row that does not build or whose line is gone still fails here, and is taken
                # out of the table by hand, which the table's rules allow for exactly these two
                failed += 1
                where = " in any of its tests" if outcome == "does not build" else ""
                print(f"{row['id']}: {outcome.upper()}{where} {row['file']}:{row['line']} {row['old']!r} -> {row['new']!r}")
    if record:
        write_kills(kills)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"mutants took {usage.ru_utime + usage.ru_stime:.0f} CPU seconds with {workers} jobs")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    if len(sys.argv) < 2 or sys.argv[1] not in ("draw", "run"):
        raise SystemExit(__doc__)
    if sys.argv[1] == "draw":
        draw(sys.argv[2:])
    else:
        sys.exit(run(sys.argv[2:]))
