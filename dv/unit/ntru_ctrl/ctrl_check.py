#!/usr/bin/env python3
"""Cases for tb_rf_ntru_ctrl, and the replay of its log against the model.

gen: writes keys of the model (f and g of candidates that it solves) and the prime table.
check: runs every logged command, row write, gcd and reduction on a model of the solver
memory, and compares each traced value and the final F and G with rfmodel.keygen.
"""

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "scripts"))

from rfmodel import keygen, schedule  # noqa: E402
from rfmodel.consts import Q  # noqa: E402
import ntru_map  # noqa: E402

R = 1 << 32
MASK31 = (1 << 31) - 1
OPS = ["FWD", "INV", "PMUL", "PSCALE", "TWIDDLE", "RESIDUE", "CRT", "CENTER", "NORM", "LIFT",
       "MSUB", "SUBSH", "APPROX", "CLEAR"]
TRACES = ["FG", "FG_TOP", "LIFT", "K", "STEP"]
RESULTS = ["OK", "GCD", "SIZE", "RANGE", "REDUCTION"]
JOB_MOVE = 3


def gen(args):
    rng = random.Random(args.seed)
    with open(args.out, "w") as out:
        for logn in args.logn:
            found = 0
            while found < args.count + (1 if args.flush else 0):
                seed = bytes(rng.getrandbits(8) for _ in range(48))
                result = keygen.generate(logn, seed, limit=64)
                if result.key is None:
                    continue
                f, g, _, _ = result.key
                out.write("%d %d\n" % (logn, 2 if found == 0 and args.flush else found % 2))
                out.write(" ".join(str(v) for v in f + g) + "\n")
                found += 1
        for kind, lognes in ((3, args.cut), (4, args.sched_cut), (5, args.cut_command)):
            for logn in lognes:
                while True:
                    seed = bytes(rng.getrandbits(8) for _ in range(48))
                    result = keygen.generate(logn, seed, limit=64)
                    if result.key is not None:
                        break
                f, g, _, _ = result.key
                out.write("%d %d\n" % (logn, kind))
                out.write(" ".join(str(v) for v in f + g) + "\n")
    with open(args.out + ".primes", "w") as out:
        for entry in schedule.prime_table(rf_primes()):
            for name in schedule.PRIME_FIELDS:
                out.write("%08x\n" % entry[name])


def rf_primes():
    return schedule.max_primes(10)


def rev(value, bits):
    out = 0
    for _ in range(bits):
        out = (out << 1) | (value & 1)
        value >>= 1
    return out


def plane_rows(logm):
    return 1 << max(0, logm - 2)


class Memory:
    def __init__(self):
        self.rows = {}

    def word(self, row, index):
        return self.rows.get(row, [0, 0, 0, 0])[index]

    def set_word(self, row, index, value):
        data = list(self.rows.get(row, [0, 0, 0, 0]))
        data[index] = value & 0xFFFFFFFF
        self.rows[row] = data

    def plane(self, base, logm):
        n = 1 << logm
        return [self.word(base + c // 4, c % 4) for c in range(n)]

    def set_plane(self, base, logm, values):
        for c, v in enumerate(values):
            self.set_word(base + c // 4, c % 4, v)

    def values(self, base, logm, words, signed=True):
        planes = [self.plane(base + i * plane_rows(logm), logm) for i in range(words)]
        out = []
        for c in range(1 << logm):
            value = 0
            for i in range(words):
                digit = planes[i][c] & MASK31
                if signed and i == words - 1 and digit >> 30:
                    digit -= 1 << 31
                value += digit << (31 * i)
            out.append(value)
        return out

    def set_values(self, base, logm, words, values):
        for i in range(words):
            plane = []
            for v in values:
                digit = v >> (31 * i)
                plane.append(digit & 0xFFFFFFFF if i == words - 1 else digit & MASK31)
            self.set_plane(base + i * plane_rows(logm), logm, plane)

    def vector(self, base, count):
        return sum((self.word(base + w // 4, w % 4) & MASK31) << (31 * w) for w in range(count))

    def set_vector(self, base, count, value):
        for w in range(count):
            self.set_word(base + w // 4, w % 4, (value >> (31 * w)) & MASK31)


class Replay:
    def __init__(self):
        self.errors = 0
        self.checks = 0
        self.table = schedule.prime_table(rf_primes())
        self.by_p = {e["p"]: (k, e) for k, e in enumerate(self.table)}

    def fail(self, text):
        self.errors += 1
        if self.errors <= 30:
            print("ERROR " + text)

    def begin(self, logn):
        self.logn = logn
        self.mem = Memory()
        self.plan = schedule.plan(logn)
        self.map = ntru_map.plan(logn)

    def start(self, f, g):
        trace = keygen.Trace(keep=True)
        try:
            F, G = keygen.solve(list(f), list(g), self.plan, trace)
            self.expect = ("OK", F, G)
        except keygen.Reject as reject:
            self.expect = (reject.reason, None, None)
        self.model = {}
        for name, depth, values in trace.values:
            self.model.setdefault((name, depth), values)
        self.chain = keygen.descend(list(f), list(g), self.plan, keygen.Trace())
        self.size = False

    def prime(self, p):
        if p not in self.by_p:
            self.fail("command with p = %d, not a prime of the table" % p)
            return 0, self.table[0]
        return self.by_p[p]

    def check_twiddle(self, tw, logm, p):
        _, entry = self.prime(p)
        psi = schedule.root(p)
        n = 1 << max(logm, 0)
        for k in range(n):
            want = pow(psi, rev(k, 10), p) * R % p
            if self.mem.word(tw + k // 4, k % 4) != want:
                self.fail("twiddle table at row %d not that of p = %d" % (tw, p))
                return

    def command(self, fields):
        op = OPS[fields[1]]
        logn, a, b, y, tw, words, words2, bits, shift, scale, radix, p, p0i = fields[2:]
        getattr(self, "op_" + op.lower())(logn, a, b, y, tw, words, words2, bits, shift, scale,
                                          radix, p)

    def op_twiddle(self, logn, a, b, y, tw, words, words2, bits, shift, scale, radix, p):
        _, entry = self.prime(p)
        if scale != entry["root"]:
            self.fail("twiddle scale is not the root of p")
        psi = schedule.root(p)
        for k in range(1 << logn):
            self.mem.set_word(tw + k // 4, k % 4, pow(psi, rev(k, 10), p) * R % p)

    def op_residue(self, logn, a, b, y, tw, words, words2, bits, shift, scale, radix, p):
        _, entry = self.prime(p)
        if radix != entry["radix"]:
            self.fail("residue radix")
        values = self.mem.values(a, logn, words)
        self.mem.set_plane(y, logn, [v % p for v in values])

    def ntt(self, values, logn, p, inverse):
        n = 1 << logn
        psi = pow(schedule.root(p), 1024 >> logn, p) if logn else 1
        if inverse:
            psi = pow(psi, -1, p)
        roots = [pow(psi, 2 * rev(j, logn) + 1, p) for j in range(n)]
        out = []
        if not inverse:
            for w in roots:
                acc = 0
                for v in reversed(values):
                    acc = (acc * w + v) % p
                out.append(acc)
        else:
            powers = [1] * n
            for _ in range(n):
                out.append(sum(v * w for v, w in zip(values, powers)) % p)
                powers = [w * r % p for w, r in zip(powers, roots)]
        return out

    def op_fwd(self, logn, a, b, y, tw, words, words2, bits, shift, scale, radix, p):
        self.check_twiddle(tw, logn, p)
        self.mem.set_plane(a, logn, self.ntt(self.mem.plane(a, logn), logn, p, False))

    def op_inv(self, logn, a, b, y, tw, words, words2, bits, shift, scale, radix, p):
        self.check_twiddle(tw, logn, p)
        _, entry = self.prime(p)
        want = R * R * pow(1 << logn, -1, p) % p
        if scale != want:
            self.fail("inverse scale %d, R^2 / n is %d" % (scale, want))
        rinv = pow(R, -1, p)
        out = self.ntt(self.mem.plane(a, logn), logn, p, True)
        self.mem.set_plane(a, logn, [v * scale * rinv % p for v in out])

    def op_norm(self, logn, a, b, y, tw, words, words2, bits, shift, scale, radix, p):
        rinv = pow(R, -1, p)
        x = self.mem.plane(a, logn)
        self.mem.set_plane(y, logn - 1, [x[2 * i] * x[2 * i + 1] * rinv % p
                                          for i in range(len(x) // 2)])

    def op_lift(self, logn, a, b, y, tw, words, words2, bits, shift, scale, radix, p):
        rinv = pow(R, -1, p)
        x = self.mem.plane(a, logn - 1)
        z = self.mem.plane(b, logn)
        self.mem.set_plane(y, logn, [x[j >> 1] * z[j ^ 1] * rinv % p for j in range(1 << logn)])

    def op_crt(self, logn, a, b, y, tw, words, words2, bits, shift, scale, radix, p):
        j = words
        index, entry = self.prime(p)
        if index != j:
            self.fail("CRT step %d with prime %d" % (j, index))
        if scale != entry["crt"]:
            self.fail("CRT constant")
        r = self.mem.plane(a + j * plane_rows(logn), logn)
        if j == 0:
            x = [0] * (1 << logn)
            modulus = 1
        else:
            x = self.mem.values(y, logn, j, signed=False)
            modulus = self.mem.vector(b, j)
            if modulus != schedule.prime_product(j):
                self.fail("CRT step %d: product vector wrong" % j)
        c = entry["crt"] * pow(R, -1, p) % p
        x = [v + ((rj - v) * c % p) * modulus for v, rj in zip(x, r)]
        self.mem.set_values(y, logn, j + 1, x)
        self.mem.set_vector(tw, j + 1, modulus * p)

    def op_center(self, logn, a, b, y, tw, words, words2, bits, shift, scale, radix, p):
        x = self.mem.values(a, logn, words, signed=False)
        modulus = self.mem.vector(b, words)
        if modulus != schedule.prime_product(words):
            self.fail("centering with a wrong product vector")
        x = [v - modulus if v > (modulus - 1) // 2 else v for v in x]
        self.size |= not keygen.fits(x, bits)
        self.mem.set_values(y, logn, bits // 31 + 1, x)

    def op_msub(self, logn, a, b, y, tw, words, words2, bits, shift, scale, radix, p):
        k = self.mem.values(b, logn, 2)
        f = self.mem.values(a, logn, words2)
        x = self.mem.values(y, logn, words)
        n = 1 << logn
        prod = [0] * n
        for i in range(n):
            for j in range(n):
                if i + j < n:
                    prod[i + j] += k[i] * f[j]
                else:
                    prod[i + j - n] -= k[i] * f[j]
        x = [v - (w << shift) for v, w in zip(x, prod)]
        self.size |= not keygen.fits(x, bits)
        self.mem.set_values(y, logn, words, x)

    def op_clear(self, *args):
        self.mem.rows = {}

    def gcd(self):
        logn = self.logn
        descent, gcd, _, _ = self.map
        words = self.plan.rows[logn].fg_words
        rf = self.mem.values(descent[logn]["res_f"].base, 0, words)[0]
        rg = self.mem.values(descent[logn]["res_g"].base, 0, words)[0]
        try:
            u, v = keygen.bezout(rf, rg, self.plan.rows[logn].gcd_steps)
        except keygen.Reject:
            u, v = 0, 0
        for name, value in (("u", u), ("v", v)):
            for i in range(words):
                self.mem.rows[gcd[name].base + i] = [(value >> (31 * i)) & MASK31, 0, 0, 0]

    def move(self, base0, base1, dest0, dest1, rows):
        # the rows of the two blocks are copied in order, so the blocks must not overlap
        data = [list(self.mem.rows.get(base0 + i, [0] * 4)) for i in range(rows)]
        data += [list(self.mem.rows.get(base1 + i, [0] * 4)) for i in range(rows)]
        for i in range(rows):
            self.mem.rows[dest0 + i] = data[i]
            self.mem.rows[dest1 + i] = data[rows + i]

    def reduce(self, fields):
        depth, base_f, base_g, fg_words, base_F, base_G, base_k, lift_bits, lo, hi, steps = \
            fields[:11]
        row = self.plan.rows[depth]
        logm = self.logn - depth
        if (fg_words, lift_bits, lo, hi, steps) != (row.fg_words, row.big_bits, row.lo, row.hi,
                                                    row.step_count):
            self.fail("reduction start of depth %d with the wrong schedule row" % depth)
        f = self.mem.values(base_f, logm, row.fg_words)
        g = self.mem.values(base_g, logm, row.fg_words)
        F = self.mem.values(base_F, logm, row.big_words)
        G = self.mem.values(base_G, logm, row.big_words)
        if f != self.chain[depth][0] or g != self.chain[depth][1]:
            self.fail("f, g of depth %d not in place at the reduction" % depth)
        try:
            F, G = keygen.reduce(f, g, F, G, depth, self.plan, keygen.Trace())
        except keygen.Reject as reject:
            self.fail("model rejects the reduction of depth %d (%s)" % (depth, reject.reason))
            return
        self.mem.set_values(base_F, logm, row.FG_words, F)
        self.mem.set_values(base_G, logm, row.FG_words, G)

    def trace(self, kind, depth, base_f, base_g, words):
        kind = TRACES[kind]
        logm = self.logn - depth
        got = self.mem.values(base_f, logm, words) + self.mem.values(base_g, logm, words)
        if kind == "FG":
            want = self.chain[depth][0] + self.chain[depth][1]
        elif kind == "FG_TOP":
            want = self.model.get(("FG", depth))
        else:
            want = self.model.get(("FG large", depth))
        self.checks += 1
        if got != want:
            self.fail("logn %d trace %s depth %d differs from the model" % (self.logn, kind, depth))
        if kind in ("FG", "FG_TOP") or kind == "LIFT":
            if self.size:
                self.fail("size flag raised at trace %s depth %d" % (kind, depth))

    def done(self, result, cycles):
        _, _, ascent, _ = self.map
        result = RESULTS[result]
        self.checks += 1
        if result != self.expect[0]:
            self.fail("logn %d ended %s, model %s" % (self.logn, result, self.expect[0]))
            return
        if result == "OK":
            F = self.mem.values(ascent[0]["out_f"].base, self.logn, 1)
            G = self.mem.values(ascent[0]["out_g"].base, self.logn, 1)
            self.checks += 1
            if F != self.expect[1] or G != self.expect[2]:
                self.fail("logn %d final F, G differ from the model" % self.logn)
        print("logn %d: %s, %d cycles from the last beat of g" % (self.logn, result, cycles))


def check(args):
    replay = Replay()
    inputs = []
    solves = 0
    moving = False
    flushes = 0
    with open(args.log) as log:
        for line in log:
            words = line.split()
            kind, fields = words[0], [int(x) for x in words[1:]]
            if kind not in ("ROW", "JOB"):
                moving = False
            if kind == "SOLVE":
                logn = fields[0]
                inputs = []
                replay.begin(logn)
            elif kind == "IN":
                inputs.append(fields[0])
                if len(inputs) == 2 << logn:
                    n = 1 << logn
                    replay.start(inputs[:n], inputs[n:])
            elif kind == "CMD":
                replay.command(fields)
            elif kind == "JOB":
                moving = fields[0] == JOB_MOVE
                if moving:
                    replay.move(*fields[1:])
            elif kind == "ROW":
                if not moving:
                    replay.mem.rows[fields[0]] = [x & 0xFFFFFFFF for x in fields[1:5]]
            elif kind == "GCD":
                replay.gcd()
            elif kind == "REDUCE":
                replay.reduce(fields)
            elif kind == "TRACE":
                replay.trace(*fields)
            elif kind == "FLUSH":
                flushes += 1
            elif kind == "DONE":
                replay.done(*fields)
                solves += 1
    if solves == 0:
        replay.fail("no solve in the log")
    print("%d solves, %d flushed, %d checks, %d errors" % (solves, flushes, replay.checks,
                                                          replay.errors))
    print("TEST PASSED" if replay.errors == 0 else "TEST FAILED")
    return 0 if replay.errors == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="mode", required=True)
    g = sub.add_parser("gen")
    g.add_argument("--out", required=True)
    g.add_argument("--logn", type=int, nargs="+", default=[2, 3, 4, 5, 6])
    g.add_argument("--count", type=int, default=2)
    g.add_argument("--seed", type=int, default=1)
    g.add_argument("--flush", action="store_true", help="first key of each logn cut off by a flush")
    g.add_argument("--cut", type=int, nargs="*", default=[],
                   help="one key of each logn, solved again and cut off by a flush in each cycle "
                   "from a scale product issue to its result")
    g.add_argument("--sched-cut", type=int, nargs="*", default=[],
                   help="one key of each logn, cut off by a flush in each cycle of a schedule "
                   "fetch and followed at once by a solve of another logn, then wipes cut off")
    g.add_argument("--cut-command", type=int, nargs="*", default=[],
                   help="one key of each logn, solved again and cut off by a flush in the issue "
                   "cycle of each command and in the cycle after it")
    c = sub.add_parser("check")
    c.add_argument("--log", required=True)
    args = parser.parse_args()
    if args.mode == "gen":
        gen(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
