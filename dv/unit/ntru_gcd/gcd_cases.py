#!/usr/bin/env python3
"""Write the rf_ntru_gcd testbench cases.

Expected values come from plain integer arithmetic: gcd(Rf, Rg), u = Rf^-1 mod Rg
(pow), v = (Rf u - 1) / Rg. The word counts per logn come from rfmodel.schedule, and the
model's binary GCD (rfmodel.keygen.bezout) must give the same pair."""

import argparse
import math
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from rfmodel import keygen  # noqa: E402
from rfmodel import schedule  # noqa: E402

WORD_BITS = 31


def words_of(logn):
    return schedule.plan(logn).rows[logn].fg_words


def to_words(value, count):
    assert -(1 << (WORD_BITS * count - 1)) <= value < 1 << (WORD_BITS * count - 1)
    value %= 1 << (WORD_BITS * count)
    return [(value >> (WORD_BITS * i)) & ((1 << WORD_BITS) - 1) for i in range(count)]


def bezout(rf, rg, steps):
    if math.gcd(rf, rg) != 1:
        return False, 0, 0
    u = pow(rf, -1, rg) if rg > 1 else 0
    v = (rf * u - 1) // rg
    assert rf * u - rg * v == 1 and 0 <= u < rg
    if (rf ^ rg) & 1:
        assert keygen.bezout(rf, rg, steps) == (u, v), "the model disagrees"
    return True, u, v


def one_odd(rng, bits):
    rf = rng.getrandbits(bits) | 1
    rg = rng.getrandbits(bits) | 1
    rf, rg = (rf, rg ^ 1) if rng.getrandbits(1) else (rf ^ 1, rg)
    return max(rf, 1), max(rg, 1)


def cases_for(logn, rng, count):
    w = words_of(logn)
    top = WORD_BITS * w - 1
    limit = (1 << top) - 1
    fixed = [
        ("one_rf", 1, 2), ("one_rg", 2, 1), ("small", 3, 2), ("small", 2, 3), ("small", 7, 4),
        ("max_odd_rf", limit, limit - 1), ("max_odd_rg", limit - 1, limit),
        ("power_rg", limit, 1 << (top - 1)), ("power_rf", 1 << (top - 1), limit),
        ("one_rf_max", 1, limit - 1), ("one_rg_max", limit - 1, 1),
        ("gcd3", 9, 6), ("both_even", 4, 6), ("both_even_max", limit - 1, limit - 3),
        ("both_odd", limit, limit - 2), ("gcd_max", 3 * ((limit // 3) // 2 * 2), 3 * ((limit // 9) | 1)),
    ]
    for name, rf, rg in fixed:
        yield name, rf, rg
    for i in range(count):
        kind = i % 5
        if kind == 0:
            bits = rng.randint(1, top)
            rf, rg = one_odd(rng, bits)
            rf, rg = rf, max(1, rg >> rng.randint(0, bits - 1))
            yield "mixed", rf, rg
        elif kind == 3:
            factor = rng.choice([3, 5, 7, 97, (1 << 31) - 1, (1 << 61) - 1])
            while True:
                rf, rg = one_odd(rng, max(1, top - factor.bit_length()))
                if rf * factor <= limit and rg * factor <= limit:
                    break
            yield "common", rf * factor, rg * factor
        else:
            rf, rg = one_odd(rng, top)
            yield "full", rf, rg


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--logn", type=int, nargs="+", default=list(range(2, 9)))
    parser.add_argument("--count", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lines = []
    total = 0
    for logn in args.logn:
        w = words_of(logn)
        count = args.count if w < 100 else max(4, args.count // 8)
        sweep = None
        for name, rf, rg in cases_for(logn, rng, count):
            ok, u, v = bezout(rf, rg, schedule.plan(logn).rows[logn].gcd_steps)
            fields = [name, str(logn), str(w), str(int(ok))]
            fields += ["%08x" % x for x in to_words(rf, w) + to_words(rg, w) + to_words(u, w) + to_words(v, w)]
            lines.append(" ".join(["case"] + fields))
            total += 1
            if ok and sweep is None:
                sweep = fields
        # a wipe after the last case, a kill part way through, then the next cases
        lines.append("wipe")
        # the first solvable case of logn 2, killed in every cycle of its run
        if logn == 2 and sweep is not None:
            lines.append(" ".join(["sweep", "1"] + sweep))
        lines.append("kill %d %d %d" % (logn, w, rng.randint(1, 40 * w)))
    lines.append("end")
    Path(args.out).write_text("\n".join(lines) + "\n")
    print("gcd cases: %d over logn %s" % (total, " ".join(map(str, args.logn))))


if __name__ == "__main__":
    main()
