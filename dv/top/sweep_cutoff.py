#!/usr/bin/env python3
"""Cut a KEYGEN off with a ZEROIZE of its region at many points (make sweep-cutoff).

For each logn a first run times a KEYGEN alone. The points are then every
--step cycles from the KEYGEN's last descriptor beat to past its completion
entry, plus every cycle of the --dense windows, each given as a phase of
rf_kgen and a range of cycles from the start of that phase. The points are
split into batches, one testbench run each, run --jobs at a time. A run that
stops early is started again from the point after the one it stopped in, and
that point counts as failed. Every point ends in one line of summary.txt, and
the failing points are listed by phase at the end.
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen_cases  # noqa: E402
from cases_cutoff import ANCHOR_DESCRIPTOR, cut_points  # noqa: E402

TEST = "keygen_cutoff_sweep"
PHASES = ("IDLE", "SEED", "SAMPLE", "CHECK", "SOLVE", "EXPAND", "OUT_H", "OUT_IMAGE", "FINISH")
TIMELINE = re.compile(r"CUTOFF timeline logn (\d+) SEED (-?\d+) SAMPLE (-?\d+) CHECK (-?\d+) SOLVE (-?\d+) "
                      r"EXPAND (-?\d+) OUT_H (-?\d+) OUT_IMAGE (-?\d+) FINISH (-?\d+) HANDOVER (-?\d+) to (-?\d+) "
                      r"ENTRY (-?\d+) FETCH (-?\d+)")
START = re.compile(r"CUTOFF start (\d+) offset (-?\d+)")
POINT = re.compile(r"CUTOFF point (\d+) logn (\d+) offset (-?\d+) landed (-?\d+) phase (\d+) expected (\S+) "
                   r"status (\S+) errors (\d+)")
# assertion failures and testbench errors, attributed to the point that runs when they are printed
TROUBLE = re.compile(r"(Assertion failed|%Error|%Fatal|^ERROR|TEST FAILED)")
ASSERTION = re.compile(r"%Error: (\S+?):\d+: Assertion failed in (\S+?): '?(\S+?)'? failed")
ASSERTION_NAME = re.compile(r"Assertion failed in (\S+)")


def write_case(out_dir, logn, offsets):
    case = gen_cases.Case(TEST, 1)
    cut_points(case, logn, [(ANCHOR_DESCRIPTOR, offset) for offset in offsets])
    gen_cases.write_constants(out_dir)
    case.write(out_dir)


def run(binary, out_dir, budget):
    log = os.path.join(out_dir, "run.log")
    # assertion failures are counted per point, so the simulator goes on past them
    command = [binary, "+test=" + TEST, "+cases=" + out_dir, "+verilator+seed+1", "+verilator+error+limit+100000"]
    with open(log, "w") as out:
        try:
            subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, cwd=out_dir, timeout=budget)
        except subprocess.TimeoutExpired:
            out.write("\nSWEEP TIMEOUT after %d s\n" % budget)
    with open(log, errors="replace") as lines:
        return lines.read().splitlines()


def short(line):
    match = ASSERTION_NAME.search(line)
    if match:
        return "assertion " + match.group(1).replace("TOP.tb_rf_falcon.", "")
    return line.strip()[:200]


def timeline(binary, out_dir, logn, budget):
    write_case(out_dir, logn, [])
    lines = run(binary, out_dir, budget)
    for line in lines:
        match = TIMELINE.search(line)
        if match:
            values = [int(value) for value in match.groups()]
            trouble = [short(text) for text in lines if TROUBLE.search(text)]
            return {"anchors": dict(zip(PHASES[1:], values[1:9])), "handover": values[9],
                    "handover_last": values[10], "entry": values[11], "trouble": trouble}
    raise SystemExit("no timeline in %s/run.log" % out_dir)


def run_batch(binary, out_dir, logn, offsets, budget):
    # points in order; a run that stops early leaves the rest to another run
    results = []
    attempt = 0
    while offsets:
        folder = os.path.join(out_dir, "try%d" % attempt)
        write_case(folder, logn, offsets)
        lines = run(binary, folder, budget)
        current = None
        trouble = []
        done = 0
        for line in lines:
            match = START.search(line)
            if match:
                current = int(match.group(1))
                trouble = []
                continue
            match = POINT.search(line)
            if match:
                number = int(match.group(1))
                results.append({"offset": int(match.group(3)), "landed": int(match.group(4)),
                                "phase": PHASES[int(match.group(5))] if int(match.group(5)) < len(PHASES) else
                                match.group(5), "expected": match.group(6), "status": match.group(7),
                                "errors": int(match.group(8)), "trouble": trouble, "stopped": False})
                done = number + 1
                current = None
                trouble = []
                continue
            if current is not None and TROUBLE.search(line):
                trouble.append(short(line))
        if done < len(offsets):
            if current is None:
                current = done
            tail = [short(line) for line in lines[-6:] if line.strip()]
            results.append({"offset": offsets[current], "landed": None, "phase": "?", "expected": "?",
                            "status": "none", "errors": 0, "trouble": trouble or tail, "stopped": True})
            offsets = offsets[current + 1:]
        else:
            offsets = []
        attempt += 1
    return results


def failed(point):
    return point["stopped"] or point["errors"] != 0 or bool(point["trouble"])


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--binary", required=True)
    parser.add_argument("--build", required=True, help="lanes-pipes-slots-max_logn of the binary")
    parser.add_argument("--out", required=True)
    parser.add_argument("--degrees", type=int, nargs="+", default=[2, 4])
    parser.add_argument("--step", type=int, default=50)
    parser.add_argument("--dense", nargs=3, action="append", metavar=("PHASE", "FROM", "TO"), default=[],
                        help="every cycle from FROM to TO after the start of PHASE, repeatable")
    parser.add_argument("--batch", type=int, default=20)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--budget", type=int, default=3600, help="seconds a run may take")
    args = parser.parse_args()

    gen_cases.CFG.update(zip(gen_cases.BUILD_FIELDS, (int(value) for value in args.build.split("-"))))
    binary = os.path.abspath(args.binary)
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    plans = []
    for logn in args.degrees:
        line = timeline(binary, os.path.join(out, "logn%d" % logn, "timeline"), logn, args.budget)
        print("logn %d timeline: %s, hand-over %d to %d, entry %d" % (
            logn, " ".join("%s %d" % item for item in line["anchors"].items()), line["handover"],
            line["handover_last"], line["entry"]), flush=True)
        if line["trouble"]:
            print("logn %d reference run: %s" % (logn, "; ".join(line["trouble"][:4])), flush=True)
        offsets = set(range(0, line["entry"] + 200, args.step))
        for phase, first, last in args.dense:
            start = line["anchors"][phase.upper()]
            offsets.update(range(start + int(first), start + int(last) + 1))
        offsets = sorted(offset for offset in offsets if offset >= 0)
        for first in range(0, len(offsets), args.batch):
            plans.append((logn, len(plans), offsets[first:first + args.batch]))

    print("%d points in %d runs on build %s" % (sum(len(plan[2]) for plan in plans), len(plans), args.build),
          flush=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = {pool.submit(run_batch, binary, os.path.join(out, "logn%d" % logn, "batch%d" % number), logn,
                               offsets, args.budget): (logn, number) for logn, number, offsets in plans}
        for future in concurrent.futures.as_completed(futures):
            logn, number = futures[future]
            batch = future.result()
            for point in batch:
                point["logn"] = logn
            results.extend(batch)
            bad = sum(failed(point) for point in batch)
            print("logn %d run %d: %d points, %d failed" % (logn, number, len(batch), bad), flush=True)

    results.sort(key=lambda point: (point["logn"], point["offset"]))
    with open(os.path.join(out, "summary.txt"), "w") as summary:
        for point in results:
            summary.write("%s logn %d offset %d landed %s phase %s expected %s status %s %s\n" % (
                "FAIL" if failed(point) else "PASS", point["logn"], point["offset"], point["landed"], point["phase"],
                point["expected"], point["status"], " | ".join(point["trouble"][:3])))

    bad = [point for point in results if failed(point)]
    print("%d points on build %s, %d failed" % (len(results), args.build, len(bad)))
    for logn in sorted({point["logn"] for point in bad}):
        for phase in PHASES + ("?",):
            group = [point for point in bad if point["logn"] == logn and point["phase"] == phase]
            if not group:
                continue
            print("logn %d, ZEROIZE landed in %s: %d failed points" % (logn, phase, len(group)))
            for point in group:
                print("  offset %d (landed %s): expected %s, status %s: %s" % (
                    point["offset"], point["landed"], point["expected"], point["status"],
                    " | ".join(point["trouble"][:3]) or "%d testbench errors" % point["errors"]))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
