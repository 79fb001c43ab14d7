#!/usr/bin/env python3
"""Merge coverage data files and check line, branch and cover-point coverage of rtl/*.v.

Exits with 1 when a target is missed and with 2 when the check cannot run."""
import argparse
import collections
import os
import re
import subprocess
import sys

TARGET = 90.0
COVER_SOURCES = ("dv/sva/abt_cover_points.sv", "dv/tb/abt_tb_cover.sv")
FILE_LIST = "rtl/abt.f"

# Arms of if, case and ?: statements
BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}


def broken(problem):
    print(f"COVERAGE FAIL: {problem}")
    sys.exit(2)


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            match = re.match(r"C '(.*)' (\d+)$", text)
            if match:
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
                points.append((fields, int(match.group(2))))
            elif text and not text.startswith("#"):
                broken(f"{path}:{number}: unparsed line")
    return points


def line_set(spec):
    lines = set()
    for part in spec.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", text)
            if not match:
                broken(f"{path}:{number}: expected 'file:first[-last] reason'")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            exclusions.append((match.group(1), first, last, match.group(4)))
    return exclusions


def declared_covers(path):
    """Cover point labels of the source, with the per-slice way macro expanded."""
    with open(path, encoding="utf-8") as source:
        text = source.read()
    names = set(re.findall(r"^\s*(c_\w+)\s*:\s*$", text, re.M))
    ways = re.findall(r"c_way_hit_``s``_(\d+)", text)
    for slice_index in re.findall(r"^\s*`ABT_COVER_WAY_HITS\((\d+)\)", text, re.M):
        names.update(f"c_way_hit_{slice_index}_{way}" for way in ways)
    return names


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_results(path):
    """Verdicts of the test pass, one 'PASS target' or 'FAIL target' a line."""
    results = {}
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            match = re.fullmatch(r"(PASS|FAIL) (\S+)", text.strip())
            if not match:
                broken(f"{path}:{number}: unparsed line")
            results[match.group(2)] = match.group(1).lower()
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--annotate")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()
    problems = []
    misses = []

    # Runs and their verdicts. A data file is named after its test, with a
    # suffix where one test runs several binaries. A failing test writes no
    # data and the test pass reports it, so only passing runs are counted.
    if not os.path.exists(args.results):
        broken(f"no test results in {args.results}")
    results = read_results(args.results)
    verdicts = collections.Counter()
    present = []
    for path in args.data:
        name = os.path.basename(path)[:-len(".dat")]
        result = results.get(name.split(".")[0], "no verdict")
        verdicts[result] += 1
        if result == "fail":
            print(f"run {name}: fail, its coverage is not counted")
        elif result != "pass":
            problems.append(f"run {name}: {result}")
        elif not os.path.exists(path):
            problems.append(f"run {name}: pass, but no data file")
        elif not read_points(path):
            problems.append(f"run {name}: pass, but no points in its data file")
        else:
            present.append(path)
    named = {os.path.basename(path).split(".")[0] for path in args.data}
    for target in sorted(set(results) - named):
        problems.append(f"test {target} has no data file in the report")
    print(f"runs: {len(args.data)}, " + ", ".join(f"{n} {v}" for v, n in sorted(verdicts.items())))
    if not present:
        broken("no coverage data")

    # Merge
    commands = [["verilator_coverage", "--write", args.merged] + present]
    if args.annotate:
        commands.append(["verilator_coverage", "--annotate", args.annotate, "--annotate-min", "1",
                         args.merged])
    for command in commands:
        try:
            subprocess.run(command, check=True, stdout=subprocess.DEVNULL)
        except (OSError, subprocess.CalledProcessError) as error:
            broken(f"{command[0]}: {error}")

    # Counts by source point, summed over instances and builds
    counts = collections.Counter()
    spans = {}
    covers = collections.Counter()
    cover_lines = {}
    for fields, count in read_points(args.merged):
        kind = fields.get("t")
        if kind == "user":
            source = os.path.relpath(fields.get("f", ""))
            if source in COVER_SOURCES:
                name = fields.get("o", "").split(".")[-1]
                covers[name] += count
                cover_lines[name] = (source, int(fields["l"]))
            continue
        source = os.path.relpath(fields.get("f", ""))
        if not re.fullmatch(r"rtl/[^/]+\.v", source) or kind not in ("line", "branch"):
            continue
        key = (source, int(fields["l"]), fields.get("n"), kind, fields.get("o"))
        counts[key] += count
        spans[key] = line_set(fields.get("S", ""))

    # Exclusions
    exclusions = read_exclusions(args.exclude)
    used = set()

    def excluded(source, numbers):
        for index, (file, first, last, _) in enumerate(exclusions):
            if file == source and any(first <= number <= last for number in numbers):
                used.add(index)
                return True
        return False

    # Lines: a line is hit when any point that spans it was hit.
    # Branches: every arm of an if, case or ?: is one branch.
    line_hits = collections.defaultdict(dict)
    branch_hits = collections.defaultdict(dict)
    for key, count in counts.items():
        source, line, _, kind, arm = key
        for number in spans[key]:
            if not excluded(source, [number]):
                line_hits[source][number] = line_hits[source].get(number, False) or count > 0
        if arm in BRANCH_KINDS and not excluded(source, spans[key] or [line]):
            branch_hits[source][key] = count > 0
    excluded_covers = sorted(name for name in covers if excluded(cover_lines[name][0], [cover_lines[name][1]]))
    for index, exclusion in enumerate(exclusions):
        if index not in used:
            problems.append(f"exclusion matches no point: {exclusion[0]}:{exclusion[1]}")

    # Every file of the design must have points
    with open(FILE_LIST, encoding="utf-8") as listing:
        design = [text.strip() for text in listing if text.strip().endswith(".v")]
    for source in design:
        if source not in line_hits:
            problems.append(f"no coverage points for {source}")

    # Table
    print(f"\n{'file':28} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    uncovered = {}
    for source in sorted(set(line_hits) | set(branch_hits)):
        lines = line_hits[source]
        arms = branch_hits[source]
        row = [sum(lines.values()), len(lines), sum(arms.values()), len(arms)]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"{os.path.basename(source):28} {row[0]:5}/{row[1]:<5}{percent(row[0], row[1]):5.1f}%"
              f" {row[2]:5}/{row[3]:<5}{percent(row[2], row[3]):5.1f}%")
        missed = [n for n, hit in lines.items() if not hit]
        missed += [key[1] for key, hit in arms.items() if not hit]
        if missed:
            uncovered[source] = missed
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'total':28} {totals[0]:5}/{totals[1]:<5}{line_total:5.1f}%"
          f" {totals[2]:5}/{totals[3]:<5}{branch_total:5.1f}%")

    print("\nuncovered lines and branch arms:")
    for source, numbers in sorted(uncovered.items(), key=lambda item: -len(set(item[1]))):
        print(f"  {source}: {ranges(set(numbers))}")

    # Cover points
    print("\ncover points:")
    for name in sorted(covers):
        print(f"  {name:36} {covers[name]:10}")
    missed_covers = sorted(name for name, count in covers.items()
                           if count == 0 and name not in excluded_covers)
    print(f"cover points: {len(covers) - len(missed_covers) - len(excluded_covers)} of "
          f"{len(covers) - len(excluded_covers)} hit, {len(excluded_covers)} excluded")
    for name in excluded_covers:
        print(f"  excluded: {name}")
    for name in missed_covers:
        print(f"  not hit: {name}")

    for source in COVER_SOURCES:
        for name in sorted(declared_covers(source) - set(covers)):
            problems.append(f"cover point {name} of {source} is not in the data")
    if missed_covers:
        misses.append(f"{len(missed_covers)} cover points not hit")
    if line_total < TARGET:
        misses.append(f"line coverage {line_total:.1f}% is under {TARGET:.0f}%")
    if branch_total < TARGET:
        misses.append(f"branch coverage {branch_total:.1f}% is under {TARGET:.0f}%")
    for problem in problems + misses:
        print(f"COVERAGE FAIL: {problem}")
    if problems:
        sys.exit(2)
    if misses:
        sys.exit(1)
    print("COVERAGE PASS")


if __name__ == "__main__":
    main()
