#!/usr/bin/env python3
import argparse
import sys

SECTIONS = ["summary", "units", "macros", "timing", "paths", "end"]
SUMMARY_KEYS = ["design", "corner", "period", "cells", "area", "macros"]
TIMING_KEYS = ["worst_with_reset", "worst", "wns", "tns", "hold_wns"]


class ReportError(Exception):
    pass


def parse(path):
    sections = {}
    current = None
    with open(path) as report:
        for number, line in enumerate(report, 1):
            fields = line.split()
            if not fields:
                raise ReportError(f"{path}:{number}: empty line")
            if fields[0] == "section" and len(fields) == 2:
                current = fields[1]
                if current not in SECTIONS or current in sections:
                    raise ReportError(f"{path}:{number}: unexpected section {current}")
                sections[current] = []
                continue
            if current is None or current == "end":
                raise ReportError(f"{path}:{number}: line outside a section")
            sections[current].append((number, fields))
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        raise ReportError(f"{path}: missing sections {', '.join(missing)}")
    return sections


def pairs(path, lines, keys):
    values = {}
    for number, fields in lines:
        if len(fields) != 2 or fields[0] not in keys or fields[0] in values:
            raise ReportError(f"{path}:{number}: cannot parse {' '.join(fields)}")
        values[fields[0]] = fields[1]
    missing = [key for key in keys if key not in values]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return values


def rows(path, lines, tag, types):
    result = []
    for number, fields in lines:
        if fields[0] != tag or len(fields) != len(types) + 1:
            raise ReportError(f"{path}:{number}: cannot parse {' '.join(fields)}")
        try:
            # names keep the netlist escapes of generate indices, which are dropped for printing
            result.append([kind(value.replace("\\", "")) for kind, value in zip(types, fields[1:])])
        except ValueError as error:
            raise ReportError(f"{path}:{number}: {error}") from None
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("report")
    parser.add_argument("--expand", default="u_falcon.u_fctx", help="unit whose children are listed too")
    parser.add_argument("--paths", type=int, default=20)
    args = parser.parse_args()

    try:
        sections = parse(args.report)
        summary = pairs(args.report, sections["summary"], SUMMARY_KEYS)
        timing = pairs(args.report, sections["timing"], TIMING_KEYS)
        units = rows(args.report, sections["units"], "unit", [str, int, float, int, int])
        macros = rows(args.report, sections["macros"], "macro", [str, str, float])
        paths = rows(args.report, sections["paths"], "path", [int, float, int, str, str])
        period = float(summary["period"])
        cells = int(summary["cells"])
        area = float(summary["area"])
        worst_reset = float(timing["worst_with_reset"])
        worst = float(timing["worst"])
        wns = float(timing["wns"])
        tns = float(timing["tns"])
        hold = float(timing["hold_wns"])
        if int(summary["macros"]) != len(macros):
            raise ReportError(f"{args.report}: macro count does not match the macro list")
        # a unit synthesized alone is flat, so only the whole engine lists units
        whole = summary["design"] == "rf_falcon_build"
        if (whole and not units) or not paths:
            raise ReportError(f"{args.report}: no units or no paths")
    except (OSError, ReportError) as error:
        print(f"synth report: {error}", file=sys.stderr)
        return 1

    # the top wrapper is flattened, so the units are the first level of the hierarchy
    def listed(prefix):
        depth = prefix.count("/")
        return depth == 0 or (depth == 1 and prefix.startswith(args.expand + "/"))

    print(f"design {summary['design']}, corner {summary['corner']}")
    print(f"cells {cells}, area {area:.1f} um2, macros {len(macros)}")
    print(f"setup worst slack {worst:.1f} ps, WNS {wns:.1f} ps, TNS {tns:.1f} ps, clock {period:.0f} ps")
    reset_source = "the reset synchronizer" if whole else "the rst_n port"
    print(f"paths from {reset_source} left out, with them the worst slack is {worst_reset:.1f} ps")
    print(f"hold WNS {hold:.1f} ps before the clock tree")
    print()
    if whole:
        print(f"{'unit':<40} {'cells':>8} {'area um2':>11} {'share':>6} {'flops':>7} {'macros':>6}")
        for prefix, unit_cells, unit_area, flops, unit_macros in units:
            if listed(prefix):
                print(f"{prefix:<40} {unit_cells:>8} {unit_area:>11.1f} {100 * unit_area / area:>5.1f}% "
                      f"{flops:>7} {unit_macros:>6}")
        top_cells = sum(unit[1] for unit in units if unit[0].count("/") == 0)
        top_area = sum(unit[2] for unit in units if unit[0].count("/") == 0)
        print(f"{'cells outside the units':<40} {cells - top_cells:>8} {area - top_area:>11.1f} "
              f"{100 * (area - top_area) / area:>5.1f}%")
        print()
    masters = {}
    for _, master, macro_area in macros:
        count, total = masters.get(master, (0, 0.0))
        masters[master] = (count + 1, total + macro_area)
    print(f"{'macro':<24} {'count':>6} {'area um2':>11}")
    for master, (count, total) in sorted(masters.items()):
        print(f"{master:<24} {count:>6} {total:>11.1f}")
    print()
    print(f"{'slack ps':>9} {'depth':>5}  start -> end")
    for _, slack, depth, start, end in paths[: args.paths]:
        print(f"{slack:>9.1f} {depth:>5}  {start} -> {end}")
    print()

    # worst endpoint of each unit, and how many of its endpoints fail
    def unit_of(name):
        parts = name.split("/")
        if len(parts) > 2 and parts[0] == args.expand:
            return "/".join(parts[:2])
        return parts[0] if len(parts) > 1 else "(top level)"

    worst_by_unit = {}
    failing = {}
    for _, slack, depth, start, end in paths:
        unit = unit_of(end)
        if unit not in worst_by_unit:
            worst_by_unit[unit] = (slack, depth, start, end)
        if slack < 0:
            failing[unit] = failing.get(unit, 0) + 1
    print(f"worst path per unit among the {len(paths)} worst endpoints")
    print(f"{'unit':<40} {'failing':>7} {'slack ps':>9} {'depth':>5}  start -> end")
    for unit, (slack, depth, start, end) in sorted(worst_by_unit.items(), key=lambda item: item[1][0]):
        print(f"{unit:<40} {failing.get(unit, 0):>7} {slack:>9.1f} {depth:>5}  {start} -> {end}")

    if worst < 0 or wns < 0 or tns < 0:
        print(f"synth report: negative setup slack at the slow corner (worst {worst:.1f} ps, TNS {tns:.1f} ps)",
              file=sys.stderr)
        return 1
    print("synth report: no negative setup slack at the slow corner")
    return 0


if __name__ == "__main__":
    sys.exit(main())
