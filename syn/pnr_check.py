#!/usr/bin/env python3
"""Layout sign-off table from the routed design's reports."""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
# Clocks of the requirements with their periods (ps): the core at 450 MHz, and
# a receive and a transmit clock for each of eight GMII ports at 125 MHz and
# two XGMII ports at 156.25 MHz
PERIODS = ((r"clk", 1, 2222.0), (r"gmii_(rx|tx)_clk_\d+", 16, 8000.0), (r"xgmii_(rx|tx)_clk_\d+", 4, 6400.0))
SECTIONS = ("parasitics", "clock", "path", "router drc violations", "unrouted nets",
            "wiring faults", "standard cells", "fill and tap cells", "macros", "area")


def main(report_dir):
    summary = Path(report_dir) / "pnr_summary.txt"
    drc_report = Path(report_dir) / "5_route_drc.rpt"
    errors = []
    if not summary.is_file():
        sys.exit(f"missing {summary}")

    periods = {}
    slacks = {}
    figures = {}
    for number, line in enumerate(summary.read_text().splitlines(), 1):
        fields = line.split()
        if line.startswith("parasitics: "):
            figures["parasitics"] = line.split(": ", 1)[1]
        elif re.fullmatch(r"clock \S+ -?\d+(\.\d+)?", line):
            periods[fields[1]] = float(fields[2])
        elif re.fullmatch(r"path \S+ \S+ (setup|hold) (none|-?\d+(\.\d+)?( \S+ \S+)?)", line):
            slacks[(fields[1], fields[2], fields[3])] = None if fields[4] == "none" else float(fields[4])
        elif re.fullmatch(r"(router drc violations|unrouted nets|wiring faults|standard cells|fill and tap cells|macros): \d+", line):
            figures[line.split(":")[0]] = int(fields[-1])
        elif re.fullmatch(r"area: cells [\d.]+ fill [\d.]+ macros [\d.]+ core [\d.]+ die [\d.]+", line):
            figures["area"] = dict(zip(fields[1::2], map(float, fields[2::2])))
        else:
            errors.append(f"{summary.name}:{number}: unparsed: {line}")
    found = set(figures) | ({"clock"} if periods else set()) | ({"path"} if slacks else set())
    errors += [f"missing section: {name}" for name in SECTIONS if name not in found]

    # Clocks at the required periods, none relaxed or left out
    for pattern, count, period in PERIODS:
        named = [name for name in periods if re.fullmatch(pattern, name)]
        if len(named) != count:
            errors.append(f"{len(named)} clocks named like {pattern}, required {count}")
        errors += [f"clock {name}: period {periods[name]} ps, required {period}"
                   for name in named if abs(periods[name] - period) > 0.5]
    errors += [f"clock {name}: not a clock of the design" for name in periods
               if not any(re.fullmatch(pattern, name) for pattern, _, _ in PERIODS)]

    # Worst slack of every clock, check and corner
    print(f"{'clock':18}" + "".join(f"{check + ' ' + corner:>12}" for corner in CORNERS for check in CHECKS))
    for name in sorted(periods):
        row = []
        for corner in CORNERS:
            for check in CHECKS:
                slack = slacks.get((name, corner, check), "missing")
                if slack == "missing" or slack is None:
                    errors.append(f"clock {name}: no {check} path at {corner}")
                    row.append("none" if slack is None else "missing")
                else:
                    row.append(f"{slack:.1f}")
                    if slack < 0:
                        errors.append(f"clock {name}: {check} slack {slack} ps at {corner}")
        print(f"{name:18}" + "".join(f"{cell:>12}" for cell in row))

    # The router's count, read again from its own report
    if not drc_report.is_file():
        errors.append(f"missing {drc_report.name}")
    elif "router drc violations" in figures:
        count = len(re.findall(r"^\s*violation type:", drc_report.read_text(), re.M))
        if count != figures["router drc violations"]:
            errors.append(f"{drc_report.name} holds {count} violations, the summary "
                          f"{figures['router drc violations']}")
    for name in ("router drc violations", "unrouted nets", "wiring faults"):
        if name in figures:
            print(f"{name}: {figures[name]}")
            if figures[name] > 0:
                errors.append(f"{name}: {figures[name]}")
    if figures.get("parasitics", "flow") != "flow":
        errors.append(f"parasitics {figures['parasitics']}")
    for name in ("standard cells", "fill and tap cells", "macros"):
        if name in figures:
            print(f"{name}: {figures[name]}")
    if "area" in figures:
        print("area (um^2): " + ", ".join(f"{key} {value:.0f}" for key, value in figures["area"].items()))

    for error in errors:
        print("FAIL " + error)
    print("layout sign-off: " + ("failed" if errors else "passed"))
    return 1 if errors else 0


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: pnr_check.py REPORT_DIR")
    sys.exit(main(sys.argv[1]))
