#!/usr/bin/env python3
"""Check unit layouts from the flow's reports: pnr_check.py DIR UNIT [DIR UNIT ...]"""
import glob
import math
import os
import re
import sys

SIGNOFF_KEYS = ["setup WC", "setup BC", "hold WC", "hold BC", "unrouted", "cells"]
# Detailed-route violation records: a type line, then its sources and box
DRC_LINE = re.compile(r"(violation type: .*|\s*srcs: .*|\s*(bbox|congestion information|comment)\b.*|\s*)$")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.")


def check(work, unit):
    """Return the unit's figures and the list of problems found."""
    base = f"{work}/%s/asap7/{unit}/base"
    problems = []
    figures = {}

    signoff = base % "reports" + "/6_signoff.rpt"
    if not os.path.exists(signoff):
        return figures, [f"missing {signoff}"]
    for line in open(signoff):
        match = re.fullmatch(r"(setup \w\w|hold \w\w|unrouted|cells) (-?\d+(?:\.\d+)?)\n?", line)
        if not match or match.group(1) not in SIGNOFF_KEYS:
            problems.append(f"unparsed line in {signoff}: {line.rstrip()}")
            continue
        figures[match.group(1)] = float(match.group(2))
    problems += [f"no '{key}' in {signoff}" for key in SIGNOFF_KEYS if key not in figures]

    drc = base % "reports" + "/5_route_drc.rpt"
    if not os.path.exists(drc):
        problems.append(f"missing {drc}")
    else:
        figures["drc"] = 0
        for line in open(drc):
            if not DRC_LINE.match(line):
                problems.append(f"unparsed line in {drc}: {line.rstrip()}")
            elif line.startswith("violation type:"):
                figures["drc"] += 1

    # Run time and peak memory over every step's log
    logs = sorted(glob.glob(base % "logs" + "/[1-6]_*.log"))
    if not any(os.path.basename(log).startswith("6_report") for log in logs):
        problems.append(f"missing final report log in {base % 'logs'}")
    seconds = 0.0
    memory = 0
    for log in logs:
        found = [ELAPSED.search(line) for line in open(log, errors="replace")]
        found = [match for match in found if match]
        if not found:
            problems.append(f"no elapsed time in {log}")
            continue
        hours, minutes, secs, peak = found[-1].groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        memory = max(memory, int(peak))
    figures["hours"] = seconds / 3600
    figures["memory"] = memory / 1024 / 1024

    # A slack just below zero is written as -0.0, so the sign decides
    for key in ["setup WC", "setup BC", "hold WC", "hold BC"]:
        if math.copysign(1.0, figures.get(key, 0)) < 0:
            problems.append(f"negative {key} slack {figures[key]} ps")
    for key in ["unrouted", "drc"]:
        if figures.get(key, 0) > 0:
            problems.append(f"{key} {figures[key]:.0f}")
    return figures, problems


def main():
    args = sys.argv[1:]
    if not args or len(args) % 2:
        sys.exit(__doc__)
    failed = False
    print("%-16s %8s %9s %9s %9s %9s %5s %8s %7s %7s" % ("unit", "cells", "setup WC", "setup BC",
          "hold WC", "hold BC", "DRC", "unrouted", "hours", "peak GB"))
    for work, unit in zip(args[::2], args[1::2]):
        figures, problems = check(work, unit)
        row = [figures.get(key) for key in SIGNOFF_KEYS[:4]]
        print("%-16s %8s %9s %9s %9s %9s %5s %8s %7s %7s" % (
            unit, "%.0f" % figures["cells"] if "cells" in figures else "-",
            *["%.1f" % value if value is not None else "-" for value in row],
            "%d" % figures["drc"] if "drc" in figures else "-",
            "%.0f" % figures["unrouted"] if "unrouted" in figures else "-",
            "%.2f" % figures["hours"] if "hours" in figures else "-",
            "%.1f" % figures["memory"] if "memory" in figures else "-"))
        for problem in problems:
            print(f"  {unit}: {problem}")
        failed = failed or bool(problems)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
