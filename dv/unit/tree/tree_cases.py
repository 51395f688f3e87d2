#!/usr/bin/env python3
"""Write ffSampling jobs for the rf_tree testbench with rfmodel's expected z and tape use."""

import os
import random
import struct
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from rfmodel import consts, fpmath, sampler  # noqa: E402

MAX_LOGN = 10
HN_MAX = 1 << (MAX_LOGN - 1)
# work-memory bases: t0, t1, z0, z1 and scratch, each aligned to the largest polynomial
BASES = (0, HN_MAX, 2 * HN_MAX, 3 * HN_MAX, 4 * HN_MAX)
HOSTILE = 0xFFFFFFFFFFFFFFFF


def bits(x):
    return struct.unpack("<Q", struct.pack("<d", x))[0]


class ListTape:
    def __init__(self, records):
        self.records = records
        self.position = 0

    def peek(self, index):
        return self.records[self.position + index]

    def consume(self, count):
        self.position += count


class Limit(Exception):
    pass


def random_tree(rng, logn, low, high):
    if logn == 0:
        return rng.uniform(low, high)
    hn = 1 << (logn - 1)
    l10 = [(rng.gauss(0.0, 0.6), rng.gauss(0.0, 0.6)) for _ in range(hn)]
    return (l10, random_tree(rng, logn - 1, low, high), random_tree(rng, logn - 1, low, high))


def tree_entries(tree, logn):
    """The tree as region entries: l10 per entry, a logn 1 node as (l10) and (leaf_a, leaf_b)."""
    l10, left, right = tree
    if logn == 1:
        return [l10[0], (left, right)]
    return list(l10) + tree_entries(left, logn - 1) + tree_entries(right, logn - 1)


def build_job(rng, logn, hostile_from=None):
    p = consts.params(logn)
    low = 1.0 / p.sigma_max
    high = 1.0 / p.sigma_min
    tree = random_tree(rng, logn, low, high)
    hn = 1 << (logn - 1)
    t0 = [(rng.gauss(0.0, 400.0), rng.gauss(0.0, 400.0)) for _ in range(hn)]
    t1 = [(rng.gauss(0.0, 400.0), rng.gauss(0.0, 400.0)) for _ in range(hn)]
    records = [rng.getrandbits(144).to_bytes(18, "little") for _ in range(12 * (1 << logn) + 200)]
    if hostile_from is not None:
        records[hostile_from:] = [r[:10] + HOSTILE.to_bytes(8, "little") for r in records[hostile_from:]]
    tape = ListTape(records)

    def pair_fn(c0, c1, isigma):
        z0, z1, _, limit = sampler.pair(c0, c1, isigma, tape, p)
        if limit:
            raise Limit()
        return z0, z1

    try:
        z0, z1 = fpmath.ffsampling(t0, t1, tree, logn, pair_fn)
        limit = False
    except Limit:
        z0 = z1 = []
        limit = True
    return p, tree, t0, t1, records, z0, z1, limit, tape.position


def main():
    out = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = random.Random(seed)
    # (logn, first hostile record, cycles before an abort)
    plan = [(2, None, 0), (3, None, 0), (4, None, 900), (4, None, 0), (5, None, 0), (6, None, 0),
            (3, 20, 0)]
    if len(sys.argv) > 3 and sys.argv[3] == "more":
        plan = [(2, None, 0)] * 3 + [(3, None, 0)] * 3 + plan
    lines = []
    for logn, hostile, abort in plan:
        p, tree, t0, t1, records, z0, z1, limit, used = build_job(rng, logn, hostile)
        tree_row = 1 << logn
        entries = tree_entries(tree, logn)
        assert len(entries) == fpmath.tree_size(logn) // 2
        lines.append("J %d %d %d %d %d %d %d %016x %d %d %d" % (
            logn, tree_row, *BASES, bits(p.sigma_min), int(limit), used, len(records)))
        if len(entries) % 2:
            entries.append((0.0, 0.0))
        for r in range(len(entries) // 2):
            lo, hi = entries[2 * r], entries[2 * r + 1]
            lines.append("G %d %016x%016x%016x%016x" % (
                tree_row + r, bits(hi[0]), bits(hi[1]), bits(lo[0]), bits(lo[1])))
        for k, (a, b) in enumerate(zip(t0, t1)):
            lines.append("W %d %016x %016x" % (BASES[0] + k, bits(a[0]), bits(a[1])))
            lines.append("W %d %016x %016x" % (BASES[1] + k, bits(b[0]), bits(b[1])))
        for rec in records:
            base = int.from_bytes(rec[0:9], "little")
            lines.append("T %018x %x %016x" % (base, rec[9] & 1, int.from_bytes(rec[10:18], "little")))
        for k, (a, b) in enumerate(zip(z0, z1)):
            lines.append("R %d %016x %016x" % (BASES[2] + k, bits(a[0]), bits(a[1])))
            lines.append("R %d %016x %016x" % (BASES[3] + k, bits(b[0]), bits(b[1])))
        lines.append("E %d" % abort)
    p = consts.params(9)
    with open(os.path.join(out, "tree_consts.txt"), "w") as f:
        f.write("%016x\n" % bits(fpmath.invsqrt2()))
        for v in (p.inv_2sigma2_max, p.inv_ln2, p.ln2):
            f.write("%016x\n" % bits(v))
        for c in p.exp_coefs:
            f.write("%016x\n" % c)
        for c in p.cdt:
            f.write("%018x\n" % c)
        for re, im in fpmath.twiddles():
            f.write("%016x %016x\n" % (bits(re), bits(im)))
    with open(os.path.join(out, "tree_jobs.txt"), "w") as f:
        f.write("\n".join(lines) + "\n")
    print("tree jobs: %d" % len(plan))


if __name__ == "__main__":
    main()
