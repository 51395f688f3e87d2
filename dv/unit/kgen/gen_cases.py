#!/usr/bin/env python3
"""Write the rf_kgen_sample testbench cases.

Most runs are one keygen stream of rfmodel.keygen.Stream, drawn in 2,048-word candidates
as rfmodel.keygen.generate() draws them. The edge runs use words written here so that the
base samples sit on the table entries and the coefficients on the range and norm limits.
In every run the expected f and g come from the model's sample_poly and base key table,
and the expected reason from candidate_checks, where a candidate that passes range, parity
and norm counts as a pass of the sampler."""

import argparse
import hashlib
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from rfmodel import keygen  # noqa: E402

WORDS = 2048
# rf_kgen_sample_pkg: take of the last word to done, and start to done without stalls
DONE_DELAY = 8
SAMPLE_LATENCY = WORDS - 1 + DONE_DELAY
SAMPLE_LIMIT = 26
REASONS = {"pass": 0, "range": 1, "parity": 2, "norm": 3}
SAMPLER_REASONS = ("range", "parity", "norm")

# stream modes: stall percentage of the feeder and whether beats of 8 bytes mix in
STEADY = (0, 0)
STALLED = (30, 1)


def seed_of(label):
    return hashlib.shake_256(label.encode()).digest(keygen.SEED_BYTES)


def reason_of(f, g, logn, bound):
    saved = keygen.NORM_BOUND
    keygen.NORM_BOUND = bound
    try:
        keygen.candidate_checks(f, g, logn)
    except keygen.Reject as reject:
        return reject.reason if reject.reason in SAMPLER_REASONS else "pass"
    finally:
        keygen.NORM_BOUND = saved
    return "pass"


def sample_candidates(words, logn, count, bound):
    table = keygen.key_table()
    candidates = []
    for c in range(count):
        block = words[WORDS * c:WORDS * (c + 1)]
        f = keygen.sample_poly(block[:WORDS // 2], logn, table)
        g = keygen.sample_poly(block[WORDS // 2:], logn, table)
        candidates.append((reason_of(f, g, logn, bound), f, g))
    return candidates


def stream_words(logn, seed, count):
    stream = keygen.Stream(logn, seed)
    # the feeder may end on a beat that carries a word of the next candidate
    return stream.words(WORDS * count + 2)


# words of chosen samples

def word_of(sample, rng):
    # r lies in [KT[z], KT[z-1]), on one of its ends half of the time
    table = keygen.key_table()
    z = abs(sample)
    low = table[z] if z < len(table) else 0
    high = (table[z - 1] if z > 0 else 1 << 63) - 1
    pick = rng.randrange(4)
    r = low if pick == 0 else high if pick == 1 else rng.randint(low, high)
    negative = sample < 0 or (sample == 0 and rng.randrange(2))
    return (negative << 63) | r


def samples_of(value, count, rng):
    # count samples that add up to value, in a shuffled order with cancelling pairs
    parts = [0] * count
    magnitude, sign = abs(value), (1 if value >= 0 else -1)
    k = 0
    while magnitude:
        step = min(magnitude, SAMPLE_LIMIT)
        parts[k] = sign * step
        magnitude -= step
        k += 1
    for i in range(k, count - 1, 2):
        if rng.randrange(2):
            v = rng.randint(1, SAMPLE_LIMIT)
            parts[i], parts[i + 1] = v, -v
    rng.shuffle(parts)
    return parts


def crafted_words(logn, polys, rng):
    per_coef = 1 << (10 - logn)
    words = []
    for f, g in polys:
        for coef in f + g:
            words += [word_of(s, rng) for s in samples_of(coef, per_coef, rng)]
    return words + [word_of(0, rng), word_of(SAMPLE_LIMIT, rng)]


def squares_to(total, count, limit):
    # coefficients of magnitude at most limit whose squares add up to total
    values = []
    while total:
        v = min(limit, int(total ** 0.5))
        while v * v > total:
            v -= 1
        values.append(v)
        total -= v * v
    assert len(values) <= count
    return values + [0] * (count - len(values))


def odd_norm_pair(n, norm, limit):
    # f with one odd coefficient, g with an even count of them, norm ||f||^2 + ||g||^2
    rest = norm - 1
    g = []
    if rest % 4 == 2:
        g = [1, -1]
        rest -= 2
    g += [2 * y for y in squares_to(rest // 4, n - len(g), limit // 2)]
    g = [v if i % 3 else -v for i, v in enumerate(g)]
    f = [0] * n
    f[n // 2] = -1
    return f, g


def edge_polys(logn):
    n = 1 << logn
    limit = (1 << (keygen.FG_BITS[logn] - 1)) - 1
    zero = [0] * n

    def at(values):
        out = list(zero)
        for i, v in values:
            out[i] = v
        return out

    polys = [
        (at([(0, limit)]), zero),
        (at([(n - 1, -limit)]), at([(0, 2)])),
        (at([(0, limit + 1), (1, 1)]), zero),
        (zero, at([(n - 1, -(limit + 1))])),
        (at([(0, 2), (n - 1, limit - 1)]), at([(1, 3), (2, 1)])),
        (at([(0, limit + 1), (1, limit + 1)]), at([(0, limit + 1)])),
    ]
    if n >= 64:
        # one above the norm bound with the parity met, which can only be odd
        polys.append(odd_norm_pair(n, keygen.NORM_BOUND + 1, limit))
    return polys


def plan(args):
    runs = []
    for logn in args.logn:
        count = args.count if logn <= 8 else args.big_count
        for mode, name in ((STEADY, "steady"), (STALLED, "stalled")):
            label = "%s-%s-%d" % (args.tag, name, logn)
            runs.append((label, logn, count, mode, 0, keygen.NORM_BOUND, None))
    small = [logn for logn in args.logn if logn <= 3]
    for logn in small:
        runs.append(range_run(logn, args))
    # flush partway through the first candidate, then the whole run again
    for logn, mode, cycles in ((2, STALLED, 700), (10, STEADY, 1000)):
        if logn in args.logn:
            label = "%s-flush-%d" % (args.tag, logn)
            runs.append((label, logn, 2, mode, cycles, keygen.NORM_BOUND, None))
    # a flush in each cycle from the last word of a steady candidate to its done
    if 2 in args.logn:
        last = SAMPLE_LATENCY - DONE_DELAY
        for cycles in range(last - 2, SAMPLE_LATENCY + 2):
            label = "%s-flush-tail-%d" % (args.tag, cycles)
            runs.append((label, 2, 1, STEADY, cycles, keygen.NORM_BOUND, None))
    for logn in (2, 10):
        if logn not in args.logn:
            continue
        rng = random.Random("%s-edge-%d" % (args.tag, logn))
        polys = edge_polys(logn)
        words = crafted_words(logn, polys, rng)
        label = "%s-edge-%d" % (args.tag, logn)
        runs.append((label, logn, len(polys), STALLED, 0, keygen.NORM_BOUND, (words, polys)))
        if logn == 10:
            # the bound raised to the norm of the last candidate, which then passes
            runs.append((label + "-bound", logn, len(polys), STEADY, 0, keygen.NORM_BOUND + 1,
                         (words, polys)))
    return runs


def range_run(logn, args):
    # the first seed whose first four candidates hold one that fails the range check
    for s in range(args.range_tries):
        label = "%s-range-%d-%d" % (args.tag, logn, s)
        words = stream_words(logn, seed_of(label), 4)
        reasons = [c[0] for c in sample_candidates(words, logn, 4, keygen.NORM_BOUND)]
        if "range" in reasons:
            return (label, logn, reasons.index("range") + 1, STALLED, 0, keygen.NORM_BOUND, None)
    raise SystemExit("no range failure at logn %d in %d seeds" % (logn, args.range_tries))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--logn", type=int, nargs="+", default=[2, 3, 4, 5, 6, 7, 8, 9, 10])
    parser.add_argument("--count", type=int, default=5, help="candidates per run at logn 2 to 8")
    parser.add_argument("--big-count", type=int, default=4,
                        help="candidates per run at logn 9 and 10")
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
    for label, logn, count, (stall, mixed), flush_at, bound, crafted in runs:
        if crafted is None:
            words = stream_words(logn, seed_of(label), count)
        else:
            words = crafted[0]
        candidates = sample_candidates(words, logn, count, bound)
        if crafted is not None:
            assert [(c[1], c[2]) for c in candidates] == crafted[1], "crafted words of " + label
        lines.append("run %d %d %d %d %d %d %d %d" % (logn, count, stall, mixed, flush_at,
                                                     keygen.FG_BITS[logn], bound, len(words)))
        lines += ["%016x" % w for w in words]
        for reason, f, g in candidates:
            seen[reason] = seen.get(reason, 0) + 1
            lines.append("cand %d" % REASONS[reason])
            lines += ["%d" % v for v in f + g]
        print("%s: logn %d, %s" % (label, logn, " ".join(c[0] for c in candidates)))
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text("\n".join(lines) + "\n")
    summary = ", ".join("%s %d" % (r, seen.get(r, 0)) for r in REASONS)
    print("%d runs, candidates: %s" % (len(runs), summary))
    missing = [r for r in REASONS if r not in seen]
    if args.require_all and missing:
        raise SystemExit("no candidate with reason %s" % ", ".join(missing))


if __name__ == "__main__":
    main()
