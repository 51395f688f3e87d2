#!/usr/bin/env python3
import argparse
import re
import sys


class ReportError(Exception):
    pass


def parse(path):
    ports = {}
    instances = None
    with open(path) as report:
        for number, line in enumerate(report, 1):
            fields = line.split()
            if instances is not None:
                raise ReportError(f"{path}:{number}: line after the end")
            if len(fields) == 2 and fields[0] == "end":
                instances = int(fields[1])
                continue
            if len(fields) != 5 or fields[0] not in ("input", "output"):
                raise ReportError(f"{path}:{number}: cannot parse {line.strip()!r}")
            direction, bit, late, early, pin = fields
            port = re.sub(r"\[\d+\]$", "", bit)
            entry = ports.setdefault(port, {"direction": direction, "bits": 0, "untimed": 0, "late": None,
                                            "early": None})
            if entry["direction"] != direction:
                raise ReportError(f"{path}:{number}: {port} is both an input and an output")
            entry["bits"] += 1
            if late == "none" or early == "none":
                if late != early:
                    raise ReportError(f"{path}:{number}: only one of the two delays is timed")
                entry["untimed"] += 1
                continue
            try:
                late, early = float(late), float(early)
            except ValueError:
                raise ReportError(f"{path}:{number}: cannot parse {line.strip()!r}") from None
            if entry["late"] is None or late > entry["late"][0]:
                entry["late"] = (late, pin)
            if entry["early"] is None or early < entry["early"][0]:
                entry["early"] = (early, pin)
    if instances is None:
        raise ReportError(f"{path}: no end line, the report is cut short")
    if not ports:
        raise ReportError(f"{path}: no ports")
    return ports, instances


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("report")
    args = parser.parse_args()
    try:
        ports, instances = parse(args.report)
    except (OSError, ReportError) as error:
        print(f"boundary: {error}", file=sys.stderr)
        return 1

    print(f"# {instances} instances, latest arrival at WC and earliest at BC over every bit")
    for port, entry in ports.items():
        kind = "input" if entry["direction"] == "input" else "output"
        if entry["late"] is None:
            print(f"# {port}: no timed path in {entry['bits']} bits")
            continue
        note = f", {entry['untimed']} of {entry['bits']} bits untimed" if entry["untimed"] else ""
        print(f"# {port}: max at {entry['late'][1]}, min at {entry['early'][1]}{note}")
        print(f"set_{kind}_delay -max {entry['late'][0]:.0f} -clock clk [get_ports {port}]")
        print(f"set_{kind}_delay -min {entry['early'][0]:.0f} -clock clk [get_ports {port}]")
    return 0


if __name__ == "__main__":
    sys.exit(main())
