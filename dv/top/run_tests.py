#!/usr/bin/env python3
"""Run the rf_falcon top-level tests and judge them against the known-failure list.

A test passes when the simulation exits with 0 and prints a line starting
"TEST PASSED". Without --strict a failing test named in the list is accepted
and a listed test that passes is an error. A reason starting with "build:"
covers a testbench that does not build, any other reason a failure at run time.
"""

import argparse
import os
import subprocess
import sys


def read_known(path):
    known = {}
    with open(path) as lines:
        for line in lines:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def run_one(binary, name, cases, log_dir, seed, extra):
    log_path = os.path.join(log_dir, name + ".log")
    with open(log_path, "w") as log:
        result = subprocess.run([os.path.abspath(binary), "+test=" + name, "+cases=" + os.path.abspath(cases),
                                 "+verilator+seed+%d" % seed] + extra,
                                stdout=log, stderr=subprocess.STDOUT, cwd=log_dir)
    with open(log_path, errors="replace") as log:
        text = log.read().splitlines()
    passed = result.returncode == 0 and any(line.startswith("TEST PASSED") for line in text)
    summary = [line for line in text if line.startswith("CYCLES ")]
    detail = [line for line in text if line.startswith(("ERROR", "TEST FAILED", "%Error", "%Fatal", "[")) and
              "Verilog $stop" not in line]
    return passed, summary, detail[:4], log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--binary", required=True)
    parser.add_argument("--build-log", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--known", help="known-failure list")
    parser.add_argument("--strict", action="store_true", help="every failure counts")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plusarg", action="append", default=[], help="extra simulator argument, repeatable")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    known = {} if args.strict or not args.known else read_known(args.known)
    for name in known:
        if name not in args.tests:
            print("known-failure list names %s, which is not a test" % name)
            return 1

    built = os.path.exists(args.binary)
    if not built:
        print("testbench did not build, see %s" % args.build_log)
        if os.path.exists(args.build_log):
            with open(args.build_log, errors="replace") as log:
                for line in [text for text in log.read().splitlines() if text.startswith("%Error")][:5]:
                    print("  " + line)

    unexpected_fail = []
    unexpected_pass = []
    log_dir = os.path.dirname(os.path.abspath(args.build_log))
    for name in args.tests:
        reason = known.get(name)
        if built:
            passed, summary, detail, log_path = run_one(args.binary, name, args.cases, log_dir, args.seed,
                                                               args.plusarg)
            listed = reason is not None and not reason.startswith("build:")
        else:
            passed, summary, detail, log_path = False, [], ["testbench did not build"], args.build_log
            listed = reason is not None and reason.startswith("build:")
        for line in summary:
            print("  " + line)
        if passed and reason is None:
            print("PASS       %s" % name)
        elif passed:
            print("NOW PASSES %s (listed as a known failure: %s)" % (name, reason))
            unexpected_pass.append(name)
        elif listed:
            print("KNOWN FAIL %s (%s)" % (name, reason))
        else:
            print("FAIL       %s (log %s)" % (name, log_path))
            for line in detail:
                print("    " + line)
            unexpected_fail.append(name)

    if unexpected_fail:
        print("failing tests not in the known-failure list: %s" % " ".join(unexpected_fail))
    if unexpected_pass:
        print("listed known failures that now pass: %s" % " ".join(unexpected_pass))
    if unexpected_fail or unexpected_pass:
        return 1
    print("top-level tests: %d, every result as the known-failure list expects" % len(args.tests))
    return 0


if __name__ == "__main__":
    sys.exit(main())
