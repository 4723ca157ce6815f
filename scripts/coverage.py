#!/usr/bin/env python3
"""Merge the coverage files of a test run and report the RTL's line and branch
coverage per unit and the testbench's cover points.

The suites of --list must each have left at least one .dat file in their build
folder (make coverage, or make test COVERAGE=1). verilator_coverage merges them
and writes an lcov file, whose lines are checked against the points read here.
A line counts when a coverage point covers it. The branches are Verilator's
branch points (both arms of every if and ?:) and the items of every case.
Exclusions and the listed misses of dv/known_issues.txt are applied as the
verification document describes.
"""
import argparse
import collections
import glob
import os
import re
import shutil
import subprocess
import sys

# suites that run no RTL and so leave no coverage file
MODEL_ONLY_SUITES = {"ldpc_model"}

TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")
FIELD = re.compile(r"\x01([a-zA-Z]+)\x02([^\x01]*)")


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                entries.append(line)
    return entries


def read_points(path, root):
    points = []
    with open(path, errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise SystemExit("%s: not a coverage file" % path)
        for number, text in enumerate(handle, 2):
            match = POINT.match(text.rstrip("\n"))
            if not match:
                raise SystemExit("%s:%d: unparsed line" % (path, number))
            fields = dict(FIELD.findall(match.group(1)))
            if not {"f", "l", "t"} <= fields.keys():
                raise SystemExit("%s:%d: point without file, line or type" % (path, number))
            covered = []
            for span in fields.get("S", fields["l"]).split(","):
                first, _, last = span.partition("-")
                covered += range(int(first), int(last or first) + 1)
            fields["f"] = os.path.relpath(os.path.realpath(fields["f"]), root)
            fields["lines"] = covered
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def rtl_file(path):
    return path.startswith("rtl/") and not path.endswith("_chk.sv")


def summarize(points):
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    for point in points:
        for line in point["lines"]:
            key = (point["f"], line)
            lines[key] = max(lines[key], point["count"])
        if point["t"] == "branch" or point.get("o") == "case":
            key = (point["f"], point["l"], point.get("n"), point.get("o"))
            branches[key] += point["count"]
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", help="folder holding one build folder per suite")
    parser.add_argument("--list", default="dv/suites.txt")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--only", nargs="*", help="suites to merge, the whole list by default")
    args = parser.parse_args()
    root = os.getcwd()
    passed, failed, waived = 0, 0, 0

    def check(ok, what):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print("FAIL " + what)

    if not shutil.which("verilator_coverage"):
        print("FAIL verilator_coverage not found")
        print("coverage: 0 passed, 1 failed")
        return 1

    # coverage files of every suite
    suites = [entry.split(None, 1)[0] for entry in read_list(args.list)]
    if args.only:
        suites = [suite for suite in suites if suite in args.only]
    files = []
    print("suite          files")
    for suite in suites:
        if suite in MODEL_ONLY_SUITES:
            print("%-14s     -  runs the Python reference model only, no RTL to cover" % suite)
            continue
        found = sorted(path for path in glob.glob(os.path.join(args.build, suite, "**", "*.dat"),
                                                  recursive=True)
                       if not path.endswith("__verFiles.dat"))
        print("%-14s %5d" % (suite, len(found)))
        check(found, "suite %s left no coverage file" % suite)
        files += found
    if not files:
        print("coverage: %d passed, %d failed" % (passed, failed))
        return 1

    # merge and lcov file
    merged = os.path.join(args.build, "coverage.dat")
    info = os.path.join(args.build, "coverage.info")
    for command in (["verilator_coverage", "--write", merged] + files,
                    ["verilator_coverage", "--write-info", info, merged]):
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
            print("FAIL %s" % " ".join(command[:3]))
            print("coverage: %d passed, %d failed" % (passed, failed + 1))
            return 1
    points = read_points(merged, root)

    # the lcov lines of the rtl must be the lines found here
    info_lines = set()
    source = None
    with open(info) as handle:
        for text in handle:
            if text.startswith("SF:"):
                source = os.path.relpath(os.path.realpath(text[3:].strip()), root)
            elif text.startswith("DA:") and rtl_file(source):
                info_lines.add((source, int(text[3:].split(",")[0])))
    rtl_points = [point for point in points if rtl_file(point["f"]) and point["t"] != "user"]
    lines, branches = summarize(rtl_points)
    check(info_lines == set(lines), "lcov lines differ from the coverage points (%d against %d)"
          % (len(info_lines), len(lines)))

    # rtl files of the shipped builds that no merged run instrumented
    listed = set()
    for file_list in glob.glob("rtl/pnf_*.f"):
        listed.update(line for line in read_list(file_list) if rtl_file(line))
    silent = sorted(listed - {point["f"] for point in rtl_points})
    print("\nrtl files with no coverage point: %s" % (" ".join(silent) or "none"))

    # exclusions, each removing the points that start on a matching line
    print("\nexclusion                          lines  branches  reason")
    text_cache = {}
    for entry in read_list(args.exclusions):
        parts = [part.strip() for part in entry.split(" | ")]
        if len(parts) != 3 or not parts[2]:
            check(False, "exclusion without a file, pattern or reason: %s" % entry)
            continue
        path, pattern, reason = parts
        if path not in text_cache:
            text_cache[path] = open(path).read().split("\n") if os.path.exists(path) else []
        source_lines = text_cache[path]
        regex = re.compile(pattern)
        kept = [point for point in rtl_points if point["f"] != path or not regex.match(
            "\n".join(source_lines[int(point["l"]) - 1:int(point["l"]) + 2]))]
        new_lines, new_branches = summarize(kept)
        removed_lines = len(lines) - len(new_lines)
        removed_branches = len(branches) - len(new_branches)
        print("%-34s %5d %9d  %s" % (path, removed_lines, removed_branches, reason))
        if any(point["f"] == path for point in rtl_points):
            check(len(kept) < len(rtl_points), "exclusion matches no point: %s %s" % (path, pattern))
        rtl_points, lines, branches = kept, new_lines, new_branches

    # per unit and in total
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        units[path.split("/")[1]][0] += count > 0
        units[path.split("/")[1]][1] += 1
    for (path, *_), count in branches.items():
        units[path.split("/")[1]][2] += count > 0
        units[path.split("/")[1]][3] += 1
    print("\nunit         lines hit / total      %   branches hit / total      %")
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        total = [a + b for a, b in zip(total, figures)]
        print("%-10s %10d / %-6d %6.1f %15d / %-6d %6.1f" % (
            unit, figures[0], figures[1], percent(figures[0], figures[1]),
            figures[2], figures[3], percent(figures[2], figures[3])))
    print("%-10s %10d / %-6d %6.1f %15d / %-6d %6.1f" % (
        "total", total[0], total[1], percent(total[0], total[1]),
        total[2], total[3], percent(total[2], total[3])))
    known = {}
    for entry in read_list(args.known):
        key, reason = [part.strip() for part in entry.split("|", 1)]
        known[key] = reason
    for kind, figure in (("lines", percent(total[0], total[1])),
                         ("branches", percent(total[2], total[3]))):
        listed = re.search(r"(\d+(?:\.\d+)?)%", known.get("coverage:" + kind, ""))
        if figure >= TARGET:
            check(True, "")
        elif listed and figure >= float(listed.group(1)):
            print("%s %.1f%% below the %.0f%% target, listed at %s%%" % (
                kind, figure, TARGET, listed.group(1)))
            waived += 1
        else:
            check(False, "%s %.1f%% below the %.0f%% target" % (kind, figure, TARGET))

    # uncovered lines per file
    print("\nuncovered lines")
    misses = collections.defaultdict(list)
    for (path, line), count in sorted(lines.items()):
        if count == 0:
            misses[path].append(line)
    for path, numbers in sorted(misses.items()):
        ranges = []
        for number in numbers:
            if ranges and number == ranges[-1][1] + 1:
                ranges[-1][1] = number
            else:
                ranges.append([number, number])
        print("%s: %s" % (path, ", ".join(
            str(a) if a == b else "%d-%d" % (a, b) for a, b in ranges)))

    print("\nuncovered branches, as line and arm")
    arms = collections.defaultdict(list)
    for (path, line, _, arm), count in sorted(branches.items(), key=lambda item: (
            item[0][0], int(item[0][1]), int(item[0][2] or 0))):
        if count == 0:
            arms[path].append("%s %s" % (line, arm))
    for path, names in sorted(arms.items()):
        print("%s: %s" % (path, ", ".join(names)))

    # cover points of the testbench
    print("\ncover point                                   hits")
    covers = collections.defaultdict(int)
    for point in points:
        if point["t"] == "user" and point["f"].startswith("dv/"):
            covers[point.get("o", "")] += point["count"]
    check(covers, "no cover point in the coverage files")
    for name, count in sorted(covers.items()):
        print("%-44s %6d" % (name, count))
        if count == 0 and "coverage:" + name in known:
            waived += 1
        else:
            check(count > 0, "cover point %s never hit" % name)

    print("known misses as listed in %s: %d" % (args.known, waived))
    print("coverage: %d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
