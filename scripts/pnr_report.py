#!/usr/bin/env python3
import argparse
import re
import sys

SECTIONS = ["summary", "timing", "end"]
SUMMARY_KEYS = ["design", "period", "retimed", "stage", "cells", "macros", "area", "core_area", "wire_length"]
CORNERS = ["wc", "bc"]
TIMING_KEYS = [f"{check}_{corner}" for corner in CORNERS
               for check in ("setup", "setup_tns", "hold", "hold_tns", "recovery", "removal")]


class ReportError(Exception):
    pass


def parse(path):
    sections = {}
    current = None
    with open(path) as report:
        for number, line in enumerate(report, 1):
            fields = line.split()
            if len(fields) != 2:
                raise ReportError(f"{path}:{number}: cannot parse {line.strip()!r}")
            if fields[0] == "section":
                current = fields[1]
                if current not in SECTIONS or current in sections:
                    raise ReportError(f"{path}:{number}: unexpected section {current}")
                sections[current] = {}
                continue
            if current is None or current == "end":
                raise ReportError(f"{path}:{number}: line outside a section")
            if fields[0] in sections[current]:
                raise ReportError(f"{path}:{number}: {fields[0]} given twice")
            sections[current][fields[0]] = fields[1]
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        raise ReportError(f"{path}: missing sections {', '.join(missing)}")
    return sections


def number(path, values, key, allow_none=False):
    if key not in values:
        raise ReportError(f"{path}: missing {key}")
    if allow_none and values[key] == "none":
        return None
    try:
        return float(values[key])
    except ValueError:
        raise ReportError(f"{path}: {key} is {values[key]!r}, not a number") from None


# the router writes one block per violation, each opening with its rule
def drc_count(path):
    count = 0
    with open(path) as report:
        for number, line in enumerate(report, 1):
            text = line.strip()
            if not text:
                continue
            if text.startswith("violation type:"):
                count += 1
            elif count == 0 or not re.match(r"^(srcs|comment|bbox|layer|type)\b", text):
                raise ReportError(f"{path}:{number}: cannot parse {text!r}")
    return count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("report")
    parser.add_argument("drc")
    args = parser.parse_args()

    try:
        sections = parse(args.report)
        summary = sections["summary"]
        timing = sections["timing"]
        for key in SUMMARY_KEYS:
            if key not in summary:
                raise ReportError(f"{args.report}: missing {key}")
        extra = [key for key in list(summary) + list(timing) if key not in SUMMARY_KEYS + TIMING_KEYS]
        if extra:
            raise ReportError(f"{args.report}: unknown {', '.join(extra)}")
        period = number(args.report, summary, "period")
        cells = int(number(args.report, summary, "cells"))
        macros = int(number(args.report, summary, "macros"))
        area = number(args.report, summary, "area")
        core_area = number(args.report, summary, "core_area")
        wire_length = number(args.report, summary, "wire_length")
        checks = {}
        for corner in CORNERS:
            for key in ("setup", "setup_tns", "hold", "hold_tns"):
                checks[key, corner] = number(args.report, timing, f"{key}_{corner}")
            for key in ("recovery", "removal"):
                checks[key, corner] = number(args.report, timing, f"{key}_{corner}", allow_none=True)
            if (checks["recovery", corner] is None) != (checks["removal", corner] is None):
                raise ReportError(f"{args.report}: recovery and removal must both be given or both be none")
        if summary["stage"] not in ("route", "grt", "cts"):
            raise ReportError(f"{args.report}: stage is {summary['stage']!r}")
        if summary["retimed"] not in ("0", "1"):
            raise ReportError(f"{args.report}: retimed is {summary['retimed']!r}")
        if core_area <= 0:
            raise ReportError(f"{args.report}: empty core")
        routed = summary["stage"] == "route"
        drc = drc_count(args.drc) if routed else None
    except (OSError, ReportError) as error:
        print(f"pnr report: {error}", file=sys.stderr)
        return 1

    print(f"design {summary['design']}, clock {period:.0f} ps")
    if summary["retimed"] == "1":
        print("timed against the current constraint.sdc, not the port delays the layout was made with")
    print(f"cells {cells} (macros {macros}), utilization {100 * area / core_area:.1f}% of {core_area:.1f} um2")
    for corner in CORNERS:
        name = corner.upper()
        setup, setup_tns = checks["setup", corner], checks["setup_tns", corner]
        hold, hold_tns = checks["hold", corner], checks["hold_tns", corner]
        print(f"setup {name}: worst slack {setup:.1f} ps, WNS {min(setup, 0):.1f} ps, TNS {setup_tns:.1f} ps")
        print(f"hold {name}: worst slack {hold:.1f} ps, WNS {min(hold, 0):.1f} ps, TNS {hold_tns:.1f} ps")
        if checks["recovery", corner] is None:
            print(f"recovery and removal {name}: no reset input")
        else:
            print(f"recovery {name}: worst slack {checks['recovery', corner]:.1f} ps, "
                  f"removal {name}: worst slack {checks['removal', corner]:.1f} ps")
    if not routed:
        source = "global routes" if summary["stage"] == "grt" else "placement"
        print(f"stage {summary['stage']}, parasitics estimated from {source}: not routed, so no DRC count or wire length")
        print("pnr: NOT MET")
        return 1
    print(f"router DRC violations {drc}")
    print(f"wire length {wire_length:.1f} um")

    negative = [f"{key} {corner.upper()}" for (key, corner), value in checks.items()
                if key not in ("setup_tns", "hold_tns") and value is not None and value < 0]
    if negative:
        print("negative slack: " + ", ".join(negative))
    met = not negative and drc == 0
    print("pnr: " + ("met" if met else "NOT MET"))
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
