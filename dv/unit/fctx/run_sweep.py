#!/usr/bin/env python3
"""Run the LOAD_KEY sweep binary over a range of seeds, a few processes at a time.

Each seed starts the simulation from its own random initial state
(+verilator+rand+reset+2 +verilator+seed+N) and runs the job script of key
seed modulo the key count. A run passes only on its TEST PASSED line; a crash,
a time-out or a missing line fails it, and any failure fails the sweep.
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys


def run(args, seed):
    key = seed % args.keys
    log = os.path.join(args.logs, "seed%d.log" % seed)
    command = [args.bin, "+vectors=%s" % os.path.join(args.vectors, "key%d" % key),
               "+verilator+rand+reset+2", "+verilator+seed+%d" % seed,
               "+watchdog=%d" % args.watchdog, "+timeout=%d" % args.timeout]
    with open(log, "w") as out:
        try:
            code = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=args.wall).returncode
        except subprocess.TimeoutExpired:
            code = "wall-clock time-out"
    text = open(log).read()
    passed = code == 0 and re.search(r"^TEST PASSED", text, re.M) is not None
    cycles = re.findall(r"^job \d+: opcode 1 logn (\d+) status (\d+) .* in (\d+) cycles", text, re.M)
    return seed, key, passed, code, cycles


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bin", required=True)
    parser.add_argument("--vectors", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--first", type=int, default=1)
    parser.add_argument("--seeds", type=int, default=50)
    parser.add_argument("--keys", type=int, default=3)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--watchdog", type=int, default=100000000)
    parser.add_argument("--timeout", type=int, default=2000000)
    parser.add_argument("--wall", type=int, default=3600, help="wall-clock limit of one run in seconds")
    args = parser.parse_args()
    os.makedirs(args.logs, exist_ok=True)
    if not os.access(args.bin, os.X_OK):
        sys.exit("sweep binary %s is missing" % args.bin)

    seeds = range(args.first, args.first + args.seeds)
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for seed, key, passed, code, cycles in pool.map(lambda s: run(args, s), seeds):
            degrees = " ".join("%s:%s" % (logn, status) for logn, status, _ in cycles)
            print("seed %d key %d %s (exit %s) logn:status %s" %
                  (seed, key, "PASSED" if passed else "FAILED", code, degrees), flush=True)
            if not passed:
                failed.append(seed)
    print("sweep: %d of %d seeds passed, seeds %d to %d, %d keys per degree" %
          (args.seeds - len(failed), args.seeds, args.first, args.first + args.seeds - 1, args.keys))
    if failed:
        print("sweep FAILED for seeds %s" % " ".join(str(s) for s in failed))
        sys.exit(1)


if __name__ == "__main__":
    main()
