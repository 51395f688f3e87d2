#!/usr/bin/env python3
"""Write the rf_kgen_check testbench cases.

Most runs are a keygen stream of rfmodel.keygen.Stream, drawn in 2,048-word candidates as
rfmodel.keygen.generate() draws them. Seeds are searched for the results that the fixed
seeds do not give at a logn, and for an invertibility failure at every logn asked for. The
edge runs use words written by gen_cases.crafted_words, so that the sampler leaves a chosen
f and g in its store: NTT(f) zero only at its first or only at its last output, with the
Gram-Schmidt check met, and f = g = 0, whose norm is infinite.

The testbench runs the Gram-Schmidt and invertibility checks on every candidate, whatever
the sampler found, so the expected result is that of the last two candidate checks of the
model: gram_schmidt_sum against GS_BOUND, then is_invertible(f).
Where the sampler passes a candidate, the result also agrees with candidate_checks.

The constant ports of the testbench (FFT and NTT twiddles, q and its reduction constant, the
keygen scalars and the base key table) come from the model's constant images."""

import argparse
import bisect
import hashlib
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from rfmodel import consts, keygen  # noqa: E402
from rfmodel.ntt import is_invertible, ntt  # noqa: E402
from gen_cases import crafted_words  # noqa: E402

WORDS = 2048
REASONS = {"pass": 0, "gram-schmidt": 1, "invertible": 2}
SAMPLER_REASONS = {"pass": 0, "range": 1, "parity": 2, "norm": 3}


def seed_of(label):
    return hashlib.shake_256(label.encode()).digest(keygen.SEED_BYTES)


class Sampler:
    """The model's sample_poly with a table search, for the seed searches."""

    def __init__(self):
        self.table = keygen.key_table()
        self.ascending = sorted(self.table)

    def poly(self, words, logn):
        k = 1 << (10 - logn)
        low = (1 << 63) - 1
        size = len(self.ascending)
        out = []
        for i in range(0, len(words), k):
            total = 0
            for w in words[i:i + k]:
                z = size - bisect.bisect_right(self.ascending, w & low)
                total += -z if w >> 63 else z
            out.append(total)
        return out


def check_reason(f, g, logn):
    if not keygen.gram_schmidt_sum(f, g, logn) <= keygen.GS_BOUND:
        return "gram-schmidt"
    if not is_invertible(f):
        return "invertible"
    return "pass"


def sampler_reason(f, g, logn):
    try:
        keygen.candidate_checks(f, g, logn)
    except keygen.Reject as reject:
        return reject.reason
    return "pass"


def candidates_of(words, logn, count):
    table = keygen.key_table()
    out = []
    for c in range(count):
        block = words[WORDS * c:WORDS * (c + 1)]
        f = keygen.sample_poly(block[:WORDS // 2], logn, table)
        g = keygen.sample_poly(block[WORDS // 2:], logn, table)
        full = sampler_reason(f, g, logn)
        reason = check_reason(f, g, logn)
        if full in ("pass", "gram-schmidt", "invertible"):
            assert full == reason, "model checks disagree"
        sampled = full if full in SAMPLER_REASONS else "pass"
        out.append((reason, sampled, f, g))
    return out


def stream_words(logn, seed, count):
    return keygen.Stream(logn, seed).words(WORDS * count)


def search(logn, want, tag, tries, per_seed, sampler):
    """First seed label whose first per_seed candidates hold one with the wanted result.

    Returns the label and the number of candidates up to and including that one."""
    for s in range(tries):
        label = "%s-%s-%d-%d" % (tag, want, logn, s)
        words = stream_words(logn, seed_of(label), per_seed)
        for c in range(per_seed):
            block = words[WORDS * c:WORDS * (c + 1)]
            f = sampler.poly(block[:WORDS // 2], logn)
            if want == "invertible" and is_invertible(f):
                continue
            g = sampler.poly(block[WORDS // 2:], logn)
            if check_reason(f, g, logn) == want:
                return label, c + 1
    return None, 0


def zero_at(logn, position, rng):
    """f and g with the Gram-Schmidt check met and NTT(f) zero at the one output position.

    The NTT of a constant is that constant at every output, so moving f[0] by the value of
    output position clears it."""
    n = 1 << logn
    # half the largest sum of the base samples of one coefficient
    limit = 13 << (10 - logn)
    # uniform coefficients whose squared norm lies near 12,000, where most candidates meet
    # the Gram-Schmidt bound
    spread = int((18000 / n) ** 0.5) + 1
    for _ in range(100000):
        f = [rng.randint(-spread, spread) for _ in range(n)]
        g = [rng.randint(-spread, spread) for _ in range(n)]
        shift = (-ntt(f)[position]) % consts.Q
        if shift > consts.Q // 2:
            shift -= consts.Q
        if abs(f[0] + shift) > limit:
            continue
        f[0] += shift
        zeros = [j for j, v in enumerate(ntt(f)) if v == 0]
        if zeros == [position] and check_reason(f, g, logn) == "invertible":
            return f, g
    raise SystemExit("no f with NTT(f) zero at %d alone at logn %d" % (position, logn))


def edge_run(logn, tag):
    rng = random.Random("%s-edge-%d" % (tag, logn))
    n = 1 << logn
    polys = [zero_at(logn, 0, rng), zero_at(logn, n - 1, rng), ([0] * n, [0] * n)]
    words = crafted_words(logn, polys, rng)
    return ("%s-edge-%d" % (tag, logn), logn, len(polys), (words, polys))


def plan(args):
    sampler = Sampler()
    runs = []
    notes = []
    for logn in args.logn:
        count = args.count if logn <= 8 else args.big_count
        label = "%s-stream-%d" % (args.tag, logn)
        runs.append((label, logn, count, None))
        if logn > 8:
            continue
        seen = {c[0] for c in candidates_of(stream_words(logn, seed_of(label), count), logn, count)}
        for want in ("pass", "gram-schmidt"):
            if want in seen:
                continue
            found, upto = search(logn, want, args.tag, args.tries, 4, sampler)
            if found is None:
                notes.append("no %s candidate found by search at logn %d" % (want, logn))
            else:
                runs.append((found, logn, upto, None))
    for logn in args.invertible_logn:
        found, upto = search(logn, "invertible", args.tag, args.invertible_tries, 4, sampler)
        if found is None:
            raise SystemExit("no invertible failure found by search at logn %d" % logn)
        runs.append((found, logn, upto, None))
    for logn in args.edge_logn:
        runs.append(edge_run(logn, args.tag))
    return runs, notes


def constant_lines(max_logn):
    image = consts.image({"max_logn": max_logn})
    tables = consts.keygen_tables(max_logn)
    page = consts.keygen_image(tables, {"max_logn": max_logn})
    lines = ["fftw %d" % 1024]
    for k in range(1024):
        base = consts.CW_FFT_TW + 4 * k
        re = image[base] | image[base + 1] << 32
        im = image[base + 2] | image[base + 3] << 32
        lines.append("%016x %016x" % (re, im))
    lines.append("nttw %d" % 1024)
    for k in range(1024):
        lines.append("%04x %04x" % (image[consts.CW_NTT_TW + k], image[consts.CW_NTT_ITW + k]))
    lines.append("q %d %d" % (image[consts.CW_Q], image[consts.CW_BARRETT]))
    q_squared = page[consts.CW_KG_Q_SQUARED] | page[consts.CW_KG_Q_SQUARED + 1] << 32
    lines.append("rows %d %016x" % (max_logn - 1, q_squared))
    for logn in range(consts.MIN_LOGN, max_logn + 1):
        row = consts.CW_KG_ROW + consts.CW_KG_ROW_STRIDE * (logn - consts.MIN_LOGN)
        gs = page[row + consts.CW_KG_ROW_GS_BOUND] | page[row + consts.CW_KG_ROW_GS_BOUND + 1] << 32
        lines.append("%d %d %d %016x" % (logn, page[row + consts.CW_KG_ROW_FG_BITS],
                                         page[row + consts.CW_KG_ROW_NORM_BOUND], gs))
    lines.append("table %d" % len(tables.cdt))
    for k in range(len(tables.cdt)):
        lines.append("%016x" % (page[consts.CW_KG_CDT + 2 * k] |
                                page[consts.CW_KG_CDT + 2 * k + 1] << 32))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--logn", type=int, nargs="+", default=[2, 3, 4, 5, 6, 7, 8])
    parser.add_argument("--invertible-logn", type=int, nargs="*", default=[2, 3, 4, 5, 6, 7, 8])
    parser.add_argument("--edge-logn", type=int, nargs="*", default=[2, 8],
                        help="logn of the runs of written words")
    parser.add_argument("--max-logn", type=int, default=10, help="MAX_LOGN of the build")
    parser.add_argument("--count", type=int, default=6, help="candidates per run at logn 2 to 8")
    parser.add_argument("--big-count", type=int, default=2,
                        help="candidates per run at logn 9 and 10")
    parser.add_argument("--tries", type=int, default=50, help="seeds searched per result")
    parser.add_argument("--invertible-tries", type=int, default=1500,
                        help="seeds searched for an invertible failure")
    parser.add_argument("--tag", default="kgcheck", help="seed label prefix")
    parser.add_argument("--require-all", action="store_true",
                        help="fail unless every result occurs at least once")
    args = parser.parse_args()

    runs, notes = plan(args)
    seen = {}
    lines = constant_lines(args.max_logn)
    lines.append("runs %d" % len(runs))
    for label, logn, count, crafted in runs:
        words = stream_words(logn, seed_of(label), count) if crafted is None else crafted[0]
        candidates = candidates_of(words, logn, count)
        if crafted is not None:
            assert [(c[2], c[3]) for c in candidates] == crafted[1], "crafted words of " + label
        lines.append("run %d %d %d" % (logn, count, len(words)))
        lines += ["%016x" % w for w in words]
        for reason, sampled, f, g in candidates:
            seen[reason] = seen.get(reason, 0) + 1
            gs = consts.f64_bits(keygen.gram_schmidt_sum(f, g, logn))
            lines.append("cand %d %d %016x" % (REASONS[reason], SAMPLER_REASONS[sampled], gs))
        print("%s: logn %d, %s" % (label, logn, " ".join(c[0] for c in candidates)))
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text("\n".join(lines) + "\n")
    for note in notes:
        print(note)
    summary = ", ".join("%s %d" % (r, seen.get(r, 0)) for r in REASONS)
    print("%d runs, candidates: %s" % (len(runs), summary))
    missing = [r for r in REASONS if r not in seen]
    if args.require_all and missing:
        raise SystemExit("no candidate with result %s" % ", ".join(missing))


if __name__ == "__main__":
    main()
