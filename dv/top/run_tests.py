#!/usr/bin/env python3
"""Run the rf_falcon top-level tests and judge them against the known-failure list.

A test passes when the simulation exits with 0 and prints a line starting
"TEST PASSED". Without --strict a failing test named in the list is accepted
and a listed test that passes is an error. A list entry names a test, which
then counts on every build, or test@build for one build (build as
lanes-pipes-slots-max_logn). A reason starting with "build:" covers a
testbench that does not build, any other reason a failure at run time.

With --compare the script runs no test. It reads the signature files that
passing tests wrote on several builds, one --group per test, and fails on a
missing or empty file, on a signature name missing from a file, and on any
two signatures of one name that differ.
"""

import argparse
import concurrent.futures
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))


def read_known(path, build):
    known = {}
    with open(path) as lines:
        for line in lines:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            entry, _, reason = line.partition(" ")
            name, _, only = entry.partition("@")
            known.setdefault(name, {})[only] = reason.strip()
    listed = {}
    for name, reasons in known.items():
        if build in reasons:
            listed[name] = reasons[build]
        elif "" in reasons:
            listed[name] = reasons[""]
    return known, listed


def read_test_args(path):
    # a line is a test name and its simulator arguments
    args = {}
    with open(path) as lines:
        for line in lines:
            words = line.split()
            if words and not words[0].startswith("#"):
                args.setdefault(words[0], []).extend(words[1:])
    return args


def run_one(binary, name, cases, log_dir, seed, extra, coverage_list):
    log_path = os.path.join(log_dir, name + ".log")
    signatures = os.path.join(log_dir, name + ".sig")
    if os.path.exists(signatures):
        os.remove(signatures)
    if coverage_list:
        # each test writes its own coverage file, named in the run list before it starts
        coverage = os.path.join(log_dir, name + ".cov.dat")
        if os.path.exists(coverage):
            os.remove(coverage)
        with open(coverage_list, "a") as runs:
            runs.write(coverage + "\n")
        extra = extra + ["+verilator+coverage+file+" + coverage]
    if not any(arg.startswith("+verilator+seed+") for arg in extra):
        extra = ["+verilator+seed+%d" % seed] + extra
    with open(log_path, "w") as log:
        result = subprocess.run([os.path.abspath(binary), "+test=" + name, "+cases=" + os.path.abspath(cases)] + extra,
                                stdout=log, stderr=subprocess.STDOUT, cwd=log_dir)
    with open(log_path, errors="replace") as log:
        text = log.read().splitlines()
    passed = result.returncode == 0 and any(line.startswith("TEST PASSED") for line in text)
    summary = [line for line in text if line.startswith(("CYCLES ", "TEST PASSED"))]
    detail = [line for line in text if line.startswith(("ERROR", "TEST FAILED", "%Error", "%Fatal", "[")) and
              "Verilog $stop" not in line]
    return passed, summary, detail[:4], log_path


def compare(groups):
    # every file of a group must hold every name, and every signature of a name must be equal
    bad = 0
    for group in groups:
        test, files = group[0], group[1:]
        seen = {}
        names_of = {}
        count = 0
        for path in files:
            if not os.path.exists(path):
                print("FAIL       %s: no signature file %s" % (test, path))
                bad += 1
                continue
            names_of[path] = set()
            with open(path) as lines:
                for line in lines:
                    words = line.split()
                    if len(words) != 8:
                        print("FAIL       %s: unparsed line in %s: %s" % (test, path, line.strip()))
                        bad += 1
                        continue
                    name, where, data = words[0], " ".join(words[1:7]), words[7]
                    names_of[path].add(name)
                    seen.setdefault(name, {}).setdefault(data, []).append("%s %s" % (path, where))
                    count += 1
            if not names_of[path]:
                print("FAIL       %s: empty signature file %s" % (test, path))
                bad += 1
        every = set().union(*names_of.values()) if names_of else set()
        for path, names in names_of.items():
            for name in sorted(every - names):
                print("FAIL       %s: %s has no signature %s" % (test, path, name))
                bad += 1
        for name, versions in sorted(seen.items()):
            if len(versions) != 1:
                print("FAIL       %s: signature %s differs between builds, slots or queues:" % (test, name))
                for data, places in versions.items():
                    print("    %s... from %s" % (data[:32], "; ".join(places[:4])))
                bad += 1
        if files and not bad:
            print("SAME       %s: %d names, %d signatures over %d files" % (test, len(seen), count, len(files)))
    if bad:
        print("signature comparison: %d problems" % bad)
        return 1
    print("signature comparison: every signature of each name is identical")
    return 0


def test_names():
    result = subprocess.run([sys.executable, os.path.join(HERE, "gen_cases.py"), "--out", "unused", "--list"],
                            capture_output=True, text=True, check=True)
    return set(result.stdout.split())


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--binary")
    parser.add_argument("--build-log")
    parser.add_argument("--cases")
    parser.add_argument("--build", default="2-2-2-10", help="lanes-pipes-slots-max_logn of the binary")
    parser.add_argument("--known", help="known-failure list")
    parser.add_argument("--strict", action="store_true", help="every failure counts")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1, help="simulations run at once")
    parser.add_argument("--plusarg", action="append", default=[], help="extra simulator argument, repeatable")
    parser.add_argument("--test-args", help="file of per-test simulator arguments, whose seed replaces --seed")
    parser.add_argument("--coverage", metavar="LIST", help="write a coverage file per test and name it in LIST")
    parser.add_argument("--compare", action="store_true", help="compare signature files instead of running")
    parser.add_argument("--group", nargs="+", action="append", default=[],
                        help="with --compare: a test name and its signature files")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    if args.compare:
        if not args.group:
            print("--compare needs at least one --group")
            return 1
        return compare(args.group)
    if not (args.binary and args.build_log and args.cases and args.tests):
        parser.error("--binary, --build-log, --cases and the test names are needed")

    known, listed = {}, {}
    per_test = read_test_args(args.test_args) if args.test_args else {}
    if args.known or per_test:
        names = test_names()
        if args.known:
            known, listed = read_known(args.known, args.build)
        for name in list(known) + list(per_test):
            if name not in names:
                print("%s names %s, which is not a test" % (args.known if name in known else args.test_args, name))
                return 1
    if args.strict:
        listed = {}

    built = os.path.exists(args.binary)
    if not built:
        print("testbench did not build, see %s" % args.build_log)
        if os.path.exists(args.build_log):
            with open(args.build_log, errors="replace") as log:
                for line in [text for text in log.read().splitlines() if text.startswith("%Error")][:5]:
                    print("  " + line)

    log_dir = os.path.dirname(os.path.abspath(args.build_log))
    results = {}
    if built:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
            futures = {name: pool.submit(run_one, args.binary, name, args.cases, log_dir, args.seed,
                                         per_test.get(name, []) + args.plusarg, args.coverage)
                       for name in args.tests}
            for name in args.tests:
                results[name] = futures[name].result()

    unexpected_fail = []
    unexpected_pass = []
    for name in args.tests:
        reason = listed.get(name)
        if built:
            passed, summary, detail, log_path = results[name]
            is_listed = reason is not None and not reason.startswith("build:")
        else:
            passed, summary, detail, log_path = False, [], ["testbench did not build"], args.build_log
            is_listed = reason is not None and reason.startswith("build:")
        for line in summary:
            print("  " + line)
        if passed and reason is None:
            print("PASS       %s" % name)
        elif passed:
            print("NOW PASSES %s (listed as a known failure: %s)" % (name, reason))
            unexpected_pass.append(name)
        elif is_listed:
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
    print("top-level tests on build %s: %d, every result as the known-failure list expects" %
          (args.build, len(args.tests)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
