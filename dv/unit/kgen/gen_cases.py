#!/usr/bin/env python3
"""Write the rf_kgen_sample testbench cases.

Each run is one keygen stream of rfmodel.keygen.Stream, drawn in 2,048-word candidates
as rfmodel.keygen.generate() draws them. The expected f, g come from sample_poly with the
model's base key table, and the expected reason from candidate_checks, where a candidate
that passes range, parity and norm counts as a pass of the sampler."""

import argparse
import hashlib
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from rfmodel import keygen  # noqa: E402

WORDS = 2048
REASONS = {"pass": 0, "range": 1, "parity": 2, "norm": 3}
SAMPLER_REASONS = ("range", "parity", "norm")

# stream modes: stall percentage of the feeder and whether beats of 8 bytes mix in
STEADY = (0, 0)
STALLED = (30, 1)


def seed_of(label):
    return hashlib.shake_256(label.encode()).digest(keygen.SEED_BYTES)


def reason_of(f, g, logn):
    try:
        keygen.candidate_checks(f, g, logn)
    except keygen.Reject as reject:
        return reject.reason if reject.reason in SAMPLER_REASONS else "pass"
    return "pass"


def draw(logn, seed, count):
    table = keygen.key_table()
    stream = keygen.Stream(logn, seed)
    words = []
    candidates = []
    for _ in range(count):
        block = stream.words(WORDS)
        words += block
        f = keygen.sample_poly(block[:WORDS // 2], logn, table)
        g = keygen.sample_poly(block[WORDS // 2:], logn, table)
        candidates.append((reason_of(f, g, logn), f, g))
    # the feeder may end on a beat that carries a word of the next candidate
    words += stream.words(2)
    return words, candidates


def range_seed(logn, tries, tag):
    # the first seed whose first four candidates hold one that fails the range check
    for s in range(tries):
        label = "%s-range-%d-%d" % (tag, logn, s)
        _, candidates = draw(logn, seed_of(label), 4)
        reasons = [c[0] for c in candidates]
        if "range" in reasons:
            return label, reasons.index("range") + 1
    raise SystemExit("no range failure at logn %d in %d seeds" % (logn, tries))


def plan(args):
    runs = []
    for logn in args.logn:
        count = args.count if logn <= 8 else args.big_count
        runs.append(("%s-steady-%d" % (args.tag, logn), logn, count, STEADY, 0))
        runs.append(("%s-stalled-%d" % (args.tag, logn), logn, count, STALLED, 0))
    small = [logn for logn in args.logn if logn <= 3]
    for logn in small:
        label, count = range_seed(logn, args.range_tries, args.tag)
        runs.append((label, logn, count, STALLED, 0))
    if small:
        # flush partway through the first candidate, then the whole run again
        runs.append(("%s-flush-%d" % (args.tag, small[0]), small[0], 2, STALLED, 700))
    return runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--logn", type=int, nargs="+", default=[2, 3, 4, 5, 6, 7, 8, 9, 10])
    parser.add_argument("--count", type=int, default=5, help="candidates per run at logn 2 to 8")
    parser.add_argument("--big-count", type=int, default=4, help="candidates per run at logn 9 and 10")
    parser.add_argument("--range-tries", type=int, default=200)
    parser.add_argument("--tag", default="kgen", help="seed label prefix")
    parser.add_argument("--require-all", action="store_true",
                        help="fail unless every reason occurs at least once")
    args = parser.parse_args()

    runs = plan(args)
    seen = {}
    lines = ["table %d" % len(keygen.key_table())]
    lines += ["%016x" % entry for entry in keygen.key_table()]
    lines.append("runs %d" % len(runs))
    for label, logn, count, (stall, mixed), flush_at in runs:
        words, candidates = draw(logn, seed_of(label), count)
        lines.append("run %d %d %d %d %d %d" % (logn, count, stall, mixed, flush_at, len(words)))
        lines += ["%016x" % w for w in words]
        for reason, f, g in candidates:
            seen[reason] = seen.get(reason, 0) + 1
            lines.append("cand %d" % REASONS[reason])
            lines += ["%d" % v for v in f + g]
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text("\n".join(lines) + "\n")
    summary = ", ".join("%s %d" % (r, seen.get(r, 0)) for r in REASONS)
    print("%d runs, candidates: %s" % (len(runs), summary))
    missing = [r for r in REASONS if r not in seen]
    if args.require_all and missing:
        raise SystemExit("no candidate with reason %s" % ", ".join(missing))


if __name__ == "__main__":
    main()
