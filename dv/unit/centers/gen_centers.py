#!/usr/bin/env python3
"""Write the jobs and expected values of the crafted-center test of the F context.

Each SIGN_DET job has a target (t0, t1) that the testbench writes into the work
memory in place of the one computed from the message. The target is chosen so
that the centers of the first or the last pair of SamplerZ calls stand in a
wanted relation to an integer. Every expected value comes from dv/model.
"""

import argparse
import math
import os
import random
import struct
import sys
import time

import numpy

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from rfmodel import consts, crafted, engine, ntru  # noqa: E402
from rfmodel import fpmath as fm  # noqa: E402
from rfmodel.consts import Q  # noqa: E402
from rfmodel.engine import PairLimit  # noqa: E402
from rfmodel.sampler import Tape  # noqa: E402

OP_LOAD_KEY = 1
OP_SIGN_DET = 3

PAIRS = ("first", "last")
RELATIONS = (("below", 3), ("below", 1), ("exact", 0), ("above", 1), ("above", 3), ("half", 0))

# largest coefficient of the shift of tB, which keeps rint(tB) = (c, 0) and so
# lets verify-after-sign pass on the hashed c
SHIFT_LIMIT = 0.4

MESSAGES = 200000
NEWTON_STEPS = 8
JITTER_TRIES = 3000
JITTER_STALL = 600

# first message found by a search from zero, per logn, pair and relation; a job
# that no longer reaches its relation there searches on from that message
STARTS = {
    (2, "first", "above", 1): 52061,
    (2, "first", "above", 3): 61278,
    (2, "first", "below", 1): 4764,
    (2, "first", "below", 3): 13116,
    (2, "first", "exact", 0): 4519,
    (2, "first", "half", 0): 55303,
    (2, "last", "above", 1): 3086,
    (2, "last", "above", 3): 6939,
    (2, "last", "below", 1): 30756,
    (2, "last", "below", 3): 1160,
    (2, "last", "exact", 0): 43934,
    (2, "last", "half", 0): 41157,
    (3, "first", "above", 1): 653,
    (3, "first", "above", 3): 11178,
    (3, "first", "below", 1): 11313,
    (3, "first", "below", 3): 2949,
    (3, "first", "exact", 0): 7813,
    (3, "first", "half", 0): 32826,
    (3, "last", "above", 1): 380,
    (3, "last", "above", 3): 1648,
    (3, "last", "below", 1): 9559,
    (3, "last", "below", 3): 3158,
    (3, "last", "exact", 0): 5668,
    (3, "last", "half", 0): 463,
    (9, "first", "above", 1): 173,
    (9, "first", "above", 3): 93,
    (9, "first", "below", 1): 20,
    (9, "first", "below", 3): 4,
    (9, "first", "exact", 0): 308,
    (9, "first", "half", 0): 71,
    (9, "last", "above", 1): 267,
    (9, "last", "above", 3): 679,
    (9, "last", "below", 1): 12,
    (9, "last", "below", 3): 68,
    (9, "last", "exact", 0): 10,
    (9, "last", "half", 0): 549,
}


def bits(x):
    return struct.unpack("<Q", struct.pack("<d", x))[0]


def ordered(x):
    value = struct.unpack("<q", struct.pack("<d", x))[0]
    return value if value >= 0 else -(value & 0x7FFF_FFFF_FFFF_FFFF)


def from_ordered(value):
    raw = value if value >= 0 else (-value) | (1 << 63)
    return struct.unpack("<d", struct.pack("<Q", raw & 0xFFFF_FFFF_FFFF_FFFF))[0]


def ulps(x, y):
    return ordered(x) - ordered(y)


def step(x, count):
    return from_ordered(ordered(x) + count)


def wanted(center, relation):
    kind, count = relation
    if kind == "half":
        return math.floor(center) + 0.5
    whole = float(round(center))
    # the ulps beside zero are subnormal, so zero is left out
    if whole == 0.0:
        return None
    return step(whole, -count if kind == "below" else count)


def describe(x):
    whole = round(x)
    if x == whole:
        return "on %d" % whole
    if x == math.floor(x) + 0.5:
        return "on %s" % repr(x)
    distance = ulps(x, float(whole))
    if abs(distance) <= 64:
        return "%d ulp %s %d" % (abs(distance), "below" if distance < 0 else "above", whole)
    return "at %r" % x


def write_bytes(path, data):
    with open(path, "w") as out:
        for byte in data:
            out.write("%02x\n" % byte)


def negacyclic(a, b):
    n = len(a)
    full = numpy.convolve(a, b)
    out = full[:n].copy()
    out[:n - 1] -= full[n:]
    return out


def rotate(poly, shift):
    # x^shift * poly mod x^n + 1
    n = len(poly)
    return numpy.array([poly[k - shift] if k >= shift else -poly[k - shift + n] for k in range(n)])


def first_centers(t1, logn):
    t = t1
    for size in range(logn, 2, -1):
        t = fm.split(t, size)[1]
    w = fm.lsplit(t[0], t[1])
    return w[2], w[3]


def last_centers(t0, t1, key, seed):
    pairs = []
    try:
        crafted.sample(t0, t1, key, Tape(seed), pairs)
    except PairLimit:
        return None, None
    return pairs[-1][:2], pairs


class Replay:
    # the left subtree walked again on a changed t0 with the samples of a first walk, which
    # holds while t0 moves by a few ulps; the final signing checks it
    def __init__(self, t1, key, pairs):
        self.t1 = t1
        self.key = key
        self.logn = key.logn
        results = [pair[3:5] for pair in pairs]
        if self.logn == 2:
            self.left = results
            return
        right = iter(results)
        a, b = fm.split(t1, self.logn)
        z1a, z1b = fm.ffsampling(a, b, key.tree[2], self.logn - 1, lambda c0, c1, leaf: next(right))
        self.z1 = fm.merge(z1a, z1b, self.logn)
        self.left = results[len(results) // 2:]

    def __call__(self, t0):
        centers = []
        results = iter(self.left)

        def pair_fn(center0, center1, leaf):
            centers.append((center0, center1))
            return next(results)

        if self.logn == 2:
            fm.ffsampling(t0, self.t1, self.key.tree, 2, pair_fn)
        else:
            tb = fm.tb0(t0, self.t1, self.z1, self.key.tree[0])
            c, d = fm.split(tb, self.logn)
            fm.ffsampling(c, d, self.key.tree[1], self.logn - 1, pair_fn)
        return centers[-1]


class Crafter:
    def __init__(self, key, f, g, F, G):
        self.key = key
        self.logn = key.logn
        n = 1 << key.logn
        self.n = n
        self.f = numpy.array(f, dtype=float)
        self.g = numpy.array(g, dtype=float)
        self.F = numpy.array(F, dtype=float)
        self.G = numpy.array(G, dtype=float)

        # the first centers are the coefficients n/2 - 1 and n - 1 of t1 = (e0 f + e1 g) / q
        self.first_index = (n // 2 - 1, n - 1)
        self.first_rows = []
        for j in self.first_index:
            row_f = numpy.array([self.f[(j - i) % n] * (-1.0 if i > j else 1.0) for i in range(n)])
            row_g = numpy.array([self.g[(j - i) % n] * (-1.0 if i > j else 1.0) for i in range(n)])
            self.first_rows.append(numpy.concatenate([row_f, row_g]))
        self.first_scale = float(Q)

        # the last centers are the projections on (g, -f) and x^(n/2) (g, -f)
        basis = numpy.concatenate([self.g, -self.f])
        self.last_index = (0, n // 2)
        self.last_rows = [basis, numpy.concatenate([rotate(self.g, n // 2), rotate(-self.f, n // 2)])]
        self.last_scale = float(numpy.dot(basis, basis))

    def shift(self, rows, scale, deltas):
        # e along the sign patterns of the rows, with <e, row_i> / scale = delta_i
        signs = [numpy.sign(row) for row in rows]
        matrix = numpy.array([[numpy.dot(s, row) / scale for s in signs] for row in rows])
        weights = numpy.linalg.solve(matrix, numpy.array(deltas))
        e = sum(w * s for w, s in zip(weights, signs))
        if numpy.max(numpy.abs(e)) > SHIFT_LIMIT:
            return None
        return e

    def apply(self, t0, t1, e):
        # t + e B^-1, with B^-1 = [[-F, f], [-G, g]] / q
        n = self.n
        e0, e1 = e[:n], e[n:]
        d0 = (-negacyclic(e0, self.F) - negacyclic(e1, self.G)) / Q
        d1 = (negacyclic(e0, self.f) + negacyclic(e1, self.g)) / Q
        return self.add_coefs(t0, d0), self.add_coefs(t1, d1)

    def add_coefs(self, t, coefs):
        return fm.poly_add(t, fm.fft(fm.from_coefs([float(x) for x in coefs]), self.logn))

    def nudge(self, t, index, deltas):
        coefs = [0.0] * self.n
        for j, d in zip(index, deltas):
            coefs[j] = d
        return self.add_coefs(t, coefs)


def score(centers, targets):
    if centers is None:
        return math.inf
    return sum(abs(ulps(c, w)) for c, w in zip(centers, targets))


def refine(entries, evaluate, targets, index, crafter, rng):
    # newton steps on the two coefficients, then random steps of a few ulps on single entries
    centers = evaluate(entries)
    for _ in range(NEWTON_STEPS):
        if centers is None or score(centers, targets) <= 16:
            break
        moved = crafter.nudge(entries, index, [w - c for c, w in zip(centers, targets)])
        moved_centers = evaluate(moved)
        if score(moved_centers, targets) >= score(centers, targets):
            break
        entries, centers = moved, moved_centers
    best = score(centers, targets)
    if best == math.inf:
        return None
    since = 0
    for _ in range(JITTER_TRIES):
        if best == 0 or since > JITTER_STALL:
            break
        k = rng.randrange(len(entries))
        size = rng.choice((-1, 1)) << rng.randrange(7)
        re, im = entries[k]
        trial = list(entries)
        trial[k] = (step(re, size), im) if rng.randrange(2) == 0 else (re, step(im, size))
        value = score(evaluate(trial), targets)
        since += 1
        if value < best:
            since = 0
        if value < best or (value == best and rng.randrange(2) == 0):
            entries, best = trial, value
    return entries if best == 0 else None


def craft(crafter, which, relation, tag, start):
    key = crafter.key
    logn = crafter.logn
    tried = 0
    for attempt in range(start, start + MESSAGES):
        rng = random.Random("%s %d" % (tag, attempt))
        msg = ("crafted %s %d" % (tag, attempt)).encode()
        t0, t1 = crafted.det_target(key, msg)
        seed = crafted.det_seed(key, msg)
        if which == "first":
            centers = first_centers(t1, logn)
        else:
            centers, _ = last_centers(t0, t1, key, seed)
            if centers is None:
                continue
        targets = [wanted(c, relation) for c in centers]
        if None in targets:
            continue
        if which == "first":
            e = crafter.shift(crafter.first_rows, crafter.first_scale, [w - c for c, w in zip(centers, targets)])
        else:
            e = crafter.shift(crafter.last_rows, crafter.last_scale, [w - c for c, w in zip(centers, targets)])
        if e is None:
            continue
        tried += 1
        new0, new1 = crafter.apply(t0, t1, e)
        if which == "first":
            new1 = refine(new1, lambda t: first_centers(t, logn), targets, crafter.first_index, crafter, rng)
        else:
            centers, pairs = last_centers(new0, new1, key, seed)
            if centers is None:
                continue
            new0 = refine(new0, Replay(new1, key, pairs), targets, crafter.last_index, crafter, rng)
        if new0 is None or new1 is None:
            continue
        done, sig, pairs = crafted.sign_det_with_target(key, msg, new0, new1)
        if done.status != engine.OK or done.restarts != 0:
            continue
        reached = pairs[0][:2] if which == "first" else pairs[-1][:2]
        if [bits(x) for x in reached] != [bits(x) for x in targets]:
            continue
        return msg, (t0, t1), (new0, new1), done, sig, pairs, targets, attempt, tried
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--logn", type=int, nargs="+", default=[2, 3])
    parser.add_argument("--from-zero", action="store_true", help="search every case from message 0")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    cfg = {"max_logn": 10, "key_slots": 2}
    image = consts.image(cfg)
    with open(os.path.join(args.out, "const_words.hex"), "w") as out:
        for word in range(8192):
            out.write("%08x\n" % image.get(word, 0))

    jobs = []
    failures = []
    found = {}
    case = 0
    model = engine.Engine(cfg)
    for logn in args.logn:
        f, g, F, G = ntru.keygen(logn, seed="centers-%d" % logn)
        key_file = "key%d.hex" % logn
        write_bytes(os.path.join(args.out, key_file), engine.key_image(f, g, F, G))
        done, _ = model.load_key(0, 0, logn, f, g, F, G)
        if done.status != engine.OK:
            raise SystemExit("logn %d: the key does not load" % logn)
        jobs.append("%d %d %d 0 %d %d %s - - - -" % (OP_LOAD_KEY, logn, case, done.status, done.restarts, key_file))
        key = model.regions[(0, 0)]
        crafter = Crafter(key, f, g, F, G)

        for which in PAIRS:
            for relation in RELATIONS:
                name = "%s %s %d" % (which, relation[0], relation[1])
                start = time.time()
                start_message = 0 if args.from_zero else STARTS.get((logn, which) + relation, 0)
                result = craft(crafter, which, relation, "%d %s" % (logn, name), start_message)
                if result is None:
                    print("logn %d, %s pair, %s %d: FAILED, no message reaches the relation" % (
                        logn, which, relation[0], relation[1]))
                    failures.append("logn %d %s" % (logn, name))
                    continue
                msg, old, new, done, sig, pairs, targets, attempt, tried = result
                reached = pairs[0][:2] if which == "first" else pairs[-1][:2]
                print("logn %d, %s pair, %s %d: message %d (%d crafted), %.1f s" % (
                    logn, which, relation[0], relation[1], attempt, tried, time.time() - start))
                found[(logn, which) + relation] = attempt
                for call, (w, r) in enumerate(zip(targets, reached)):
                    print("  call %d: wanted %s, reached %s (%016x)" % (call, describe(w), describe(r), bits(r)))

                case += 1
                prefix = "case%d_" % case
                write_bytes(os.path.join(args.out, prefix + "msg.hex"), msg)
                write_bytes(os.path.join(args.out, prefix + "sig.hex"), sig + bytes(-len(sig) % 16))
                with open(os.path.join(args.out, prefix + "target.hex"), "w") as out:
                    for entry, (a, b) in enumerate(zip(old[0] + old[1], new[0] + new[1])):
                        out.write("%d %016x %016x %016x %016x\n" % (entry, bits(a[0]), bits(a[1]),
                                                                   bits(b[0]), bits(b[1])))
                with open(os.path.join(args.out, prefix + "pairs.hex"), "w") as out:
                    for center0, center1, leaf, z0, z1, rounds in pairs:
                        out.write("%016x %016x %016x %d %d %d\n" % (bits(center0), bits(center1), bits(leaf),
                                                                   z0, z1, rounds))
                jobs.append("%d %d %d %d %d %d - %s %s %s %s" % (
                    OP_SIGN_DET, logn, case, len(msg), done.status, done.restarts, prefix + "msg.hex",
                    prefix + "sig.hex", prefix + "target.hex", prefix + "pairs.hex"))

    with open(os.path.join(args.out, "jobs.txt"), "w") as out:
        out.write("\n".join(jobs) + "\n")
    print("wrote %d jobs to %s" % (len(jobs), args.out))
    if args.from_zero:
        print("STARTS = {")
        for item, attempt in sorted(found.items()):
            print('    (%d, "%s", "%s", %d): %d,' % (item + (attempt,)))
        print("}")
    if failures:
        raise SystemExit("unreached relations: %s" % ", ".join(failures))


if __name__ == "__main__":
    main()
