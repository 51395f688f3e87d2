#!/usr/bin/env python3
"""Write constants, tape and pair cases with expected results for the rf_sampz testbench."""

import math
import os
import random
import struct
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import sampler_ref as ref  # noqa: E402
from rfmodel import consts as model_consts  # noqa: E402
from rfmodel import sampler as model  # noqa: E402


def bits(x):
    return struct.unpack("<Q", struct.pack("<d", x))[0]


def ulps(x, k):
    return struct.unpack("<d", struct.pack("<q", struct.unpack("<q", struct.pack("<d", x))[0] + k))[0]


def random_records(rng, count):
    return [rng.getrandbits(144).to_bytes(18, "little") for _ in range(count)]


class ListTape:
    """The model's tape interface over a fixed list of records."""

    def __init__(self, records):
        self.records = records
        self.position = 0

    def peek(self, index):
        return self.records[self.position + index]

    def consume(self, count):
        self.position += count


def leaf_limits(k):
    low = 1.0 / ref.SIGMA_MAX
    while low * ref.SIGMA_MAX < 1.0:
        low = math.nextafter(low, 2.0)
    while math.nextafter(low, 0.0) * ref.SIGMA_MAX >= 1.0:
        low = math.nextafter(low, 0.0)
    high = 1.0 / k.sigma_min
    while high * k.sigma_min > 1.0:
        high = math.nextafter(high, 0.0)
    while math.nextafter(high, 2.0) * k.sigma_min <= 1.0:
        high = math.nextafter(high, 2.0)
    return low, high


def edge_centers(rng):
    centers = []
    for base in (0.0, 1.0, -1.0, 7.0, -7.0, 0.5, -0.5, 3.5, -3.5, 1000.0, -1000.5, 12289.0):
        for k in (-3, -1, 0, 1, 3):
            centers.append(ulps(base, k) if base != 0.0 else k * 5e-324)
    centers += [2.0 ** -60, -(2.0 ** -60), -0.0, 2.0 ** -1074, -(2.0 ** -1074), math.nextafter(-1.0, 0.0)]
    rng.shuffle(centers)
    return centers


def pair_model(c0, c1, leaf, records, k):
    mine = ref.pair(c0, c1, leaf, [ref.record(r) for r in records], k)
    tape = ListTape(records)
    z0, z1, rounds, limit = model.pair(c0, c1, leaf, tape, k)
    other = (z0 or 0, z1 or 0, rounds, limit, tape.position)
    if other != tuple(mine):
        raise SystemExit("rfmodel.sampler and sampler_ref disagree on %r: %r vs %r"
                         % ((c0, c1, leaf), other, mine))
    return other


def main():
    out_dir = sys.argv[1]
    rng = random.Random(20261220)
    k = model_consts.params(9)
    typed = (ref.CDT, ref.EXP_COEFS, ref.INV_2SIGMA2_MAX, ref.LN2, ref.INV_LN2, ref.SIGMA_MAX)
    if typed != (k.cdt, k.exp_coefs, k.inv_2sigma2_max, k.ln2, k.inv_ln2, k.sigma_max):
        raise SystemExit("the typed-in sampler constants differ from rfmodel.consts")
    low, high = leaf_limits(k)
    jobs = []

    # job 0: random centers and leaves
    pairs = [(rng.uniform(-400.0, 400.0), rng.uniform(-400.0, 400.0), rng.uniform(low, high), "random")
             for _ in range(300)]
    jobs.append(pairs)

    # job 1: centers at integers and half-integers within a few ulps, leaves at the limits
    edges = edge_centers(rng)
    pairs = []
    for i in range(0, len(edges) - 1, 2):
        leaf = (low, high, rng.uniform(low, high))[i % 3]
        pairs.append((edges[i], edges[i + 1], leaf, "edge"))
    pairs.append((0.0, -0.0, low, "edge"))
    pairs.append((0.5, -0.5, high, "edge"))
    jobs.append(pairs)

    # job 2: a hostile stretch that never accepts, then ordinary pairs on the same tape
    jobs.append([(1.25, -2.75, high, "hostile"), (0.3, 0.7, low, "random"), (5.5, -5.5, high, "random")])

    # job 3: an abort in mid-pair, then job 4 starts clean on its own tape
    jobs.append([(2.5, -7.25, high, "abort")])
    jobs.append([(rng.uniform(-40.0, 40.0), rng.uniform(-40.0, 40.0), rng.uniform(low, high), "after-abort")
                 for _ in range(6)])

    tape = []
    lines = []
    for job, pairs in enumerate(jobs):
        start = len(tape)
        need = 200 * len(pairs) + 256
        records = random_records(rng, need)
        if job == 2:
            records[:128] = [r[:10] + b"\xff" * 8 for r in records[:128]]
        tape += records
        pos = 0
        for c0, c1, leaf, kind in pairs:
            if kind == "abort":
                z0, z1, rounds, limit = 0, 0, 0, False
            else:
                z0, z1, rounds, limit, used = pair_model(c0, c1, leaf, records[pos:pos + 128], k)
                pos += used
            lines.append("%d %d %016x %016x %016x %d %d %d %d %d %s\n" % (
                job, start, bits(c0), bits(c1), bits(leaf), z0, z1, rounds, int(limit), pos, kind))
        assert pos <= need

    with open(os.path.join(out_dir, "consts.txt"), "w") as f:
        for v in (k.sigma_min, k.inv_2sigma2_max, k.inv_ln2, k.ln2):
            f.write("%016x\n" % bits(v))
        for c in k.exp_coefs:
            f.write("%016x\n" % c)
        for c in k.cdt:
            f.write("%018x\n" % c)
    with open(os.path.join(out_dir, "tape.txt"), "w") as f:
        for base, sign, accept in (ref.record(r) for r in tape):
            f.write("%018x %x %016x\n" % (base, sign, accept))
    with open(os.path.join(out_dir, "cases.txt"), "w") as f:
        f.writelines(lines)
    print("rfmodel.sampler and sampler_ref agree on %d pairs over %d records" % (len(lines), len(tape)))


if __name__ == "__main__":
    main()
