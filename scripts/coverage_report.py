#!/usr/bin/env python3
"""Merge the coverage files of make coverage and summarize them per unit.

Every file named in the run list must exist and parse. Points of the RTL under
rtl/ are counted per folder (one unit each), and every folder of rtl/ must be in
UNITS. Every unit must reach TARGET in lines and in branches. Two kinds of point
are left out and counted apart: those on the lines of an `ifndef SYNTHESIS
block, which holds the assertions and the simulation-only checks, and those
inside a function body, which Verilator 5.052 never counts (every arm reads zero
even when the function is called on every clock edge). A point counts as hit
when any instance in any run hit it. Verilator block points are reported as
lines and its if/else points as branches. The functional points are the
covergroup bins of --points. The summary is written in full whatever fails.
"""

import argparse
import collections
import os
import re
import subprocess
import sys

UNITS = ["hostq", "dma", "keccak", "fpu", "fft", "keyx", "tree", "sampz", "sign", "ntt", "seq", "const",
         "common", "top", "ntru", "kgen"]
TARGET = 90.0
KINDS = {"line": "line", "branch": "branch", "covergroup": "bin", "user": "bin"}


class CoverageError(Exception):
    pass


def parse(path):
    points = []
    with open(path, errors="replace") as data:
        lines = data.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError("%s: not a coverage file" % path)
    for number, line in enumerate(lines[1:], 2):
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise CoverageError("%s:%d: cannot parse the point" % (path, number))
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    if not points:
        raise CoverageError("%s: no points" % path)
    return points


def left_out(path):
    # line numbers inside `ifndef SYNTHESIS (nested conditionals followed) and inside function bodies
    skipped = {}
    stack = []
    in_function = False
    with open(path) as source:
        for number, text in enumerate(source, 1):
            words = text.split()
            head = words[0] if words else ""
            if head in ("`ifdef", "`ifndef"):
                stack.append(head == "`ifndef" and len(words) > 1 and words[1] == "SYNTHESIS")
            elif head == "`endif" and stack:
                if stack.pop():
                    skipped[number] = "simulation"
            if any(stack):
                skipped[number] = "simulation"
            elif re.match(r"^\s*(virtual\s+)?function\b", text):
                in_function = True
            if in_function and number not in skipped:
                skipped[number] = "function"
            if re.match(r"^\s*endfunction\b", text):
                in_function = False
    return skipped


def unit_of(root, path):
    relative = os.path.relpath(os.path.realpath(path), os.path.realpath(root))
    parts = relative.split(os.sep)
    if len(parts) >= 3 and parts[0] == "rtl" and parts[-1].endswith(".sv"):
        return parts[1], relative
    return None, relative


def rtl_folders(root):
    base = os.path.join(root, "rtl")
    return sorted(name for name in os.listdir(base) if os.path.isdir(os.path.join(base, name)))


def sources_of(root, unit):
    base = os.path.join(root, "rtl", unit)
    found = []
    for folder, _, names in os.walk(base):
        found.extend(os.path.relpath(os.path.join(folder, name), root) for name in names if name.endswith(".sv"))
    return sorted(found)


def has_always(path):
    with open(path) as source:
        return any(re.match(r"^\s*always(_ff|_comb|_latch)?\b", text) for text in source)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--root", required=True)
    parser.add_argument("--runs", required=True, help="list of the coverage files the runs were to write")
    parser.add_argument("--out", required=True)
    parser.add_argument("--points", required=True, help="source of the functional cover points")
    args = parser.parse_args()

    failures = []
    try:
        if not os.path.exists(args.runs):
            raise CoverageError("no run list %s, so no instrumented test ran" % args.runs)
        with open(args.runs) as runs:
            files = sorted(set(line.strip() for line in runs if line.strip()))
        if not files:
            raise CoverageError("the run list %s is empty" % args.runs)
        missing = [path for path in files if not os.path.exists(path)]
        if missing:
            # the summary is still written from the files present, and is partial
            failures.append("%d of %d coverage files are missing, so the figures are partial" % (len(missing),
                                                                                                len(files)))
            files = [path for path in files if path not in missing]
        if not files:
            raise CoverageError("none of the coverage files of %s exists" % args.runs)

        merged = {}
        for path in files:
            for fields, count in parse(path):
                key = (fields.get("f", ""), fields.get("l", ""), fields.get("n", ""), fields.get("t", ""),
                       fields.get("o", ""), fields.get("bin", ""), fields.get("h", "") if "bin" in fields else "")
                merged[key] = merged.get(key, 0) + count
    except CoverageError as error:
        print("coverage: %s" % error)
        return 1

    args.out = os.path.abspath(args.out)
    os.makedirs(args.out, exist_ok=True)
    merged_file = os.path.join(args.out, "merged.dat")
    annotated = os.path.join(args.out, "annotated")
    # sources are named relative to the root, so verilator_coverage runs there
    result = subprocess.run(["verilator_coverage", "--write", merged_file] + files, capture_output=True, text=True,
                            cwd=args.root)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        print("coverage: verilator_coverage could not merge the files")
        return 1
    result = subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged_file],
                            capture_output=True, text=True, cwd=args.root)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        print("coverage: verilator_coverage could not annotate the sources")
        return 1

    # rtl points by unit and file, the simulation-only lines left out
    excluded_lines = {}
    counts = collections.defaultdict(lambda: collections.Counter())
    misses = collections.defaultdict(list)
    bins = []
    for (path, line, column, kind, comment, name, hierarchy), count in sorted(merged.items()):
        if kind in ("covergroup", "user"):
            if os.path.realpath(path) == os.path.realpath(args.points):
                bins.append((hierarchy or comment, count))
            continue
        if kind not in ("line", "branch"):
            continue
        # verilator records the sources by the paths it was given, relative to the make folder
        path = os.path.join(args.root, path)
        unit, relative = unit_of(args.root, path)
        if unit is None:
            continue
        if path not in excluded_lines:
            excluded_lines[path] = left_out(path)
        reason = excluded_lines[path].get(int(line))
        if reason:
            counts[(unit, relative)][reason] += 1
            continue
        counts[(unit, relative)][kind] += 1
        if count:
            counts[(unit, relative)][kind + "_hit"] += 1
        else:
            misses[relative].append((int(line), int(column or 0), "%s:%s:%s %s %s" % (relative, line, column, kind,
                                                                                   comment)))

    report = []
    report.append("%-28s %7s %7s %7s %7s %7s %7s %6s %6s" % ("unit/file", "lines", "hit", "line%", "branch", "hit",
                                                             "br%", "sim", "func"))
    folders = rtl_folders(args.root)
    for unit in UNITS:
        files_of = sorted(relative for (name, relative) in counts if name == unit)
        total = collections.Counter()
        for relative in files_of:
            total.update(counts[(unit, relative)])
        if unit not in folders:
            report.append("%-28s listed, but rtl/%s does not exist" % (unit, unit))
            failures.append("rtl/%s is listed but does not exist" % unit)
            continue
        if not files_of or total["line"] == 0 or total["branch"] == 0:
            report.append("%-28s no line or no branch points: the unit cannot be measured" % unit)
            failures.append("rtl/%s has %d line and %d branch points" % (unit, total["line"], total["branch"]))
            continue
        line_pct = percent(total["line_hit"], total["line"])
        branch_pct = percent(total["branch_hit"], total["branch"])
        below = [name for name, value in (("lines", line_pct), ("branches", branch_pct)) if value < TARGET]
        if below:
            failures.append("rtl/%s below %.0f %% of %s (lines %.1f %%, branches %.1f %%)" % (
                unit, TARGET, " and ".join(below), line_pct, branch_pct))
        report.append("%-28s %7d %7d %6.1f%% %7d %7d %6.1f%% %6d %6d %s" % (
            unit, total["line"], total["line_hit"], line_pct, total["branch"], total["branch_hit"], branch_pct,
            total["simulation"], total["function"], "below target" if below else ""))
        for relative in files_of:
            item = counts[(unit, relative)]
            report.append("  %-26s %7d %7d %6.1f%% %7d %7d %6.1f%% %6d %6d" % (
                os.path.basename(relative), item["line"], item["line_hit"], percent(item["line_hit"], item["line"]),
                item["branch"], item["branch_hit"], percent(item["branch_hit"], item["branch"]), item["simulation"],
                item["function"]))
        # a file with always blocks and no point at all was compiled into no instrumented run
        for relative in sorted(set(sources_of(args.root, unit)) - set(files_of)):
            if has_always(os.path.join(args.root, relative)):
                report.append("  %-26s no points, though it has always blocks" % os.path.basename(relative))
                failures.append("%s has always blocks but no points" % relative)
            else:
                report.append("  %-26s no points, and no always block" % os.path.basename(relative))
    for unit in sorted(set(folders) | set(name for (name, relative) in counts)):
        if unit not in UNITS:
            report.append("%-28s folder outside the unit list" % unit)
            failures.append("rtl/%s is not in the unit list" % unit)

    report.append("")
    if not bins:
        report.append("functional points: none found in %s" % args.points)
        failures.append("no functional point found in %s" % args.points)
    else:
        unhit = sum(1 for name, count in bins if count == 0)
        report.append("functional points: %d bins, %d hit, %d never hit" % (len(bins), len(bins) - unhit, unhit))
        for name, count in bins:
            report.append("  %-60s %9d%s" % (name, count, "" if count else "  never hit"))

    report.append("")
    report.append("%d coverage files merged into %s, annotated sources in %s" % (len(files), merged_file, annotated))
    report.append("")
    report.extend("missing coverage file %s" % path for path in missing)
    if failures:
        report.extend("FAIL %s" % failure for failure in failures)
    else:
        report.append("PASS every unit reaches %.0f %% of lines and of branches" % TARGET)
    text = "\n".join(report) + "\n"
    with open(os.path.join(args.out, "summary.txt"), "w") as summary:
        summary.write(text)
    with open(os.path.join(args.out, "uncovered.txt"), "w") as uncovered:
        for relative in sorted(misses):
            uncovered.write("\n".join(text for line, column, text in sorted(misses[relative])) + "\n")
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
