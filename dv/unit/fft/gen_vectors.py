#!/usr/bin/env python3
"""Vectors for the rf_fft unit testbench.

Keeps a shadow of the work memory and key region, applies every pass with
rfmodel.fpmath and writes a script for tb_fft.sv: preloads through the leaf
port, pass commands, and the expected contents of every destination.
"""

import argparse
import math
import os
import random
import struct
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from rfmodel import fpmath  # noqa: E402
from rfmodel import keygen  # noqa: E402

MAX_LOGN = 10
WORK_ENTRIES = 4 << MAX_LOGN
# one division of the iterative unit, RF_FP_DIV_STEPS + 3
DIV_CYCLES = 31

OPS = {
    "FFT": 0, "IFFT": 1, "SPLIT": 2, "MERGE": 3, "ADD": 4, "SUB": 5, "CMUL": 6,
    "CMULJ": 7, "SCALE": 8, "HALF": 9, "TB0": 10, "NORM2": 11, "LDL": 12,
    "LEAF_NORM": 13, "LOAD_INT": 14, "STORE_RND": 15, "CLEAR": 18, "COPY": 19,
    "LOAD_F64": 20, "RDIV": 21, "VSCALE": 22, "STORE_K": 23, "GS_SUM": 24, "CMP_LE": 25,
}
WORK, REGION, CONST = 0, 1, 2


def bits(x):
    return struct.unpack("<Q", struct.pack("<d", x))[0]


def from_bits(word):
    return struct.unpack("<d", struct.pack("<Q", word))[0]


QNAN = from_bits(0x7FF8000000000000)


class Script:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.work = [(0.0, 0.0)] * WORK_ENTRIES
        self.region = {}
        self.lines = []
        self.tag = 0
        self.cmds = 0

    # values
    def value(self):
        r = self.rng.random()
        if r < 0.05:
            return self.rng.choice([0.0, -0.0, 1.0, -1.0, 0.5])
        return self.rng.gauss(0.0, 1.0) * 2.0 ** self.rng.randint(-12, 12)

    def poly(self, entries):
        return [(self.value(), self.value()) for _ in range(entries)]

    # memory traffic through the leaf port
    def load(self, base, entries):
        for k, e in enumerate(entries):
            self.work[base + k] = e
            self.lines.append("W %d %016x %016x" % (base + k, bits(e[0]), bits(e[1])))

    def check(self, base, count):
        for k in range(count):
            e = self.work[base + k]
            self.lines.append("R %d %016x %016x" % (base + k, bits(e[0]), bits(e[1])))

    def region_load(self, entry, entries):
        assert entry % 2 == 0 and len(entries) % 2 == 0
        for k, e in enumerate(entries):
            self.region[entry + k] = e
        for r in range(len(entries) // 2):
            self.lines.append("G %d %s" % ((entry >> 1) + r, self.row_hex(entry + 2 * r)))

    def region_check(self, entry, count):
        for r in range(count // 2):
            self.lines.append("Q %d %s" % ((entry >> 1) + r, self.row_hex(entry + 2 * r)))

    def row_hex(self, entry):
        lo = self.region.get(entry, (0.0, 0.0))
        hi = self.region.get(entry + 1, (0.0, 0.0))
        return "%016x%016x%016x%016x" % (bits(hi[0]), bits(hi[1]), bits(lo[0]), bits(lo[1]))

    def wait(self):
        self.lines.append("X")

    def comment(self, text):
        self.lines.append("# " + text)

    # one pass command; the shadow is updated at once because the engine
    # completes passes in order
    def cmd(self, op, logn, a=0, b=0, c=0, d=0, y0=0, y1=0, scalar=0.0,
            src=(WORK, WORK, WORK), dst=WORK):
        self.tag = (self.tag + 1) & 0xFF
        self.cmds += 1
        self.lines.append("C %d %d %d %d %d %d %d %d %d %d %d %d %016x %d" % (
            OPS[op], logn, src[0], src[1], src[2], dst, a, b, c, d, y0, y1, bits(scalar), self.tag))
        self.apply(op, logn, a, b, c, d, y0, y1, scalar, src, dst)

    def get(self, src, base, count):
        if src == WORK:
            return self.work[base:base + count]
        if src == REGION:
            return [self.region.get(base + k, (0.0, 0.0)) for k in range(count)]
        gm = fpmath.twiddles()
        return [gm[base + k] for k in range(count)]

    def put(self, dst, base, values):
        for k, v in enumerate(values):
            if dst == WORK:
                self.work[base + k] = v
            else:
                self.region[base + k] = v

    def apply(self, op, logn, a, b, c, d, y0, y1, scalar, src, dst):
        hn = 1 << (logn - 1) if logn >= 1 else 1
        fm = fpmath
        if op == "FFT":
            self.put(WORK, a, fm.fft(self.get(WORK, a, hn), logn))
        elif op == "IFFT":
            self.put(WORK, a, fm.ifft(self.get(WORK, a, hn), logn))
        elif op == "SPLIT":
            f0, f1 = fm.split(self.get(WORK, a, hn), logn)
            self.put(WORK, y0, f0)
            self.put(WORK, y1, f1)
        elif op == "MERGE":
            self.put(WORK, y0, fm.merge(self.get(WORK, a, hn // 2), self.get(WORK, b, hn // 2), logn))
        elif op in ("ADD", "SUB", "CMUL", "CMULJ", "NORM2"):
            x = self.get(src[0], a, hn)
            y = self.get(src[1], b, hn)
            if op == "ADD":
                out = fm.poly_add(x, y)
            elif op == "SUB":
                out = fm.poly_sub(x, y)
            elif op == "CMUL":
                out = fm.poly_cmul(x, y)
            elif op == "CMULJ":
                out = fm.poly_cmulj(x, y)
            else:
                out = fm.poly_add(fm.poly_norm2(x), fm.poly_norm2(y))
            self.put(dst, y0, out)
        elif op == "SCALE":
            self.put(dst, y0, fm.poly_scale(self.get(src[0], a, hn), scalar))
        elif op == "HALF":
            self.put(dst, y0, [fm.chalf(e) for e in self.get(src[0], a, hn)])
        elif op == "COPY":
            self.put(dst, y0, self.get(src[0], a, hn))
        elif op == "TB0":
            t1 = self.get(src[0], a, hn)
            z1 = self.get(src[1], b, hn)
            l10 = self.get(src[2], c, hn)
            t0 = self.get(WORK, d, hn)
            self.put(dst, y0, fm.tb0(t0, t1, z1, l10))
        elif op == "LDL":
            l10, d11 = fm.ldl(self.get(src[0], a, hn), self.get(src[1], b, hn), self.get(src[2], c, hn))
            self.put(WORK, y0, d11)
            self.put(WORK, y1, l10)
        elif op == "LEAF_NORM":
            out = [(fm.mul(fm.sqrt(e[0]), scalar), fm.mul(fm.sqrt(e[1]), scalar))
                   for e in self.get(WORK, a, hn)]
            self.put(dst, y0, out)
        elif op == "CLEAR":
            self.put(WORK, a, [(0.0, 0.0)] * (1 << logn))
        elif op == "RDIV":
            self.put(dst, y0, [(fm.div(scalar, e[0]), 0.0) for e in self.get(src[0], a, hn)])
        elif op == "VSCALE":
            x = self.get(src[0], a, hn)
            y = self.get(src[1], b, hn)
            self.put(dst, y0, [(fm.mul(u[0], v[0]), fm.mul(u[1], v[0])) for u, v in zip(x, y)])
        else:
            raise ValueError(op)

    def load_int(self, logn, y0):
        n = 1 << logn
        coefs = [self.rng.randint(-(1 << 31), (1 << 31) - 1) if self.rng.random() < 0.3
                 else self.rng.randint(-3000, 3000) for _ in range(n)]
        self.tag = (self.tag + 1) & 0xFF
        self.cmds += 1
        self.lines.append("C %d %d 0 0 0 0 0 0 0 0 %d 0 %016x %d" % (OPS["LOAD_INT"], logn, y0, 0, self.tag))
        for k, v in enumerate(coefs):
            self.lines.append("I %d %d" % (v & 0xFFFFFFFF, int(k == n - 1)))
        self.put(WORK, y0, fpmath.from_coefs(coefs))

    def store_rnd(self, logn, a):
        hn = 1 << (logn - 1)
        # values near integers and exact ties exercise the rounding
        values = []
        for _ in range(hn):
            pair = []
            for _ in range(2):
                base = self.rng.randint(-100000, 100000)
                frac = self.rng.choice([0.0, 0.5, 0.25, 0.75, self.rng.random()])
                pair.append(base + frac)
            values.append(tuple(pair))
        self.load(a, values)
        self.tag = (self.tag + 1) & 0xFF
        self.cmds += 1
        self.lines.append("C %d %d 0 0 0 0 %d 0 0 0 0 0 %016x %d" % (OPS["STORE_RND"], logn, a, 0, self.tag))
        words = fpmath.to_coefs(values)
        for k, w in enumerate(words):
            v = fpmath.rint(w)
            self.lines.append("O %d %d" % (v & 0xFFFFFFFF, int(k == len(words) - 1)))


    # passes of the key generation

    def command(self, op, logn, a=0, y0=0, scalar=0.0, flag=False):
        self.tag = (self.tag + 1) & 0xFF
        self.cmds += 1
        if flag:
            self.lines.append("Z 1")
        self.lines.append("C %d %d 0 0 0 0 %d 0 0 0 %d 0 %016x %d" % (
            OPS[op], logn, a, y0, bits(scalar), self.tag))

    def load_f64(self, logn, a, coefs):
        n = 1 << logn
        assert len(coefs) == n
        self.command("LOAD_F64", logn, a=a)
        for k, v in enumerate(coefs):
            self.lines.append("L %016x %d" % (bits(v), int(k == n - 1)))
        self.put(WORK, a, [(coefs[k], coefs[k + n // 2]) for k in range(n // 2)])

    def store_k(self, logn, a, scalar):
        hn = 1 << (logn - 1)
        scaled = [(fpmath.mul(e[0], scalar), fpmath.mul(e[1], scalar)) for e in self.get(WORK, a, hn)]
        words = fpmath.to_coefs(scaled)
        limit = keygen.K_LIMIT
        flag = not all(-limit < x < limit for x in words)
        self.command("STORE_K", logn, a=a, scalar=scalar, flag=flag)
        for k, x in enumerate(words):
            v = fpmath.rint(x) if -limit < x < limit else 0
            self.lines.append("O %d %d" % (v & 0xFFFFFFFF, int(k == len(words) - 1)))
        self.put(WORK, a, scaled)
        return flag

    def gs_sum(self, logn, a, y0, scalar):
        hn = 1 << (logn - 1)
        acc = 0.0
        for e in self.get(WORK, a, hn):
            acc = fpmath.add(acc, fpmath.div(scalar, e[0]))
        gs = fpmath.mul(acc, math.ldexp(1.0, 1 - logn))
        self.command("GS_SUM", logn, a=a, y0=y0, scalar=scalar)
        self.put(WORK, y0, [(gs, 0.0)])
        return gs

    def cmp_le(self, logn, a, scalar):
        flag = self.work[a][0] <= scalar
        self.command("CMP_LE", logn, a=a, scalar=scalar, flag=flag)
        return flag


def aligned(rng, logn, avoid=()):
    size = 1 << (logn - 1) if logn >= 1 else 1
    while True:
        base = rng.randrange(0, WORK_ENTRIES // size) * size
        if all(base + size <= lo or base >= lo + ln for lo, ln in avoid):
            return base


def build(seed):
    s = Script(seed)
    rng = s.rng
    # logn 10 only for the fft, inverse fft, split, merge and the leaf traffic test, to keep the run short
    fft_logns = list(range(2, 11))
    split_logns = list(range(2, 11))
    point_logns = list(range(1, 10))

    s.comment("fft and inverse fft")
    for logn in fft_logns:
        hn = 1 << (logn - 1)
        a = aligned(rng, logn)
        s.load(a, s.poly(hn))
        s.cmd("FFT", logn, a=a)
        s.wait()
        if logn == 10:
            # 1.6 cycles per butterfly row (leaf issues stall the pipes) and 40 per stage
            s.lines.append("T %d %d" % (int(1.6 * (logn - 1) * hn / 2), 40 * (logn - 1)))
        s.check(a, hn)
        s.cmd("IFFT", logn, a=a)
        s.wait()
        s.check(a, hn)

    s.comment("split and merge")
    for logn in split_logns:
        hn = 1 << (logn - 1)
        a = aligned(rng, logn)
        y0 = aligned(rng, logn - 1, [(a, hn)])
        y1 = aligned(rng, logn - 1, [(a, hn), (y0, max(1, hn // 2))])
        s.load(a, s.poly(hn))
        s.cmd("SPLIT", logn, a=a, y0=y0, y1=y1)
        s.wait()
        s.check(y0, max(1, hn // 2))
        s.check(y1, max(1, hn // 2))
        out = aligned(rng, logn, [(y0, hn // 2), (y1, hn // 2)])
        s.cmd("MERGE", logn, a=y0, b=y1, y0=out)
        s.wait()
        s.check(out, hn)

    s.comment("pointwise")
    for logn in point_logns:
        hn = 1 << (logn - 1)
        used = []
        bases = []
        for _ in range(5):
            base = aligned(rng, logn, used)
            used.append((base, hn))
            bases.append(base)
            s.load(base, s.poly(hn))
        a, b, c, d, y = bases
        for op in ("ADD", "SUB", "CMUL", "CMULJ", "NORM2"):
            s.cmd(op, logn, a=a, b=b, y0=y)
            s.wait()
            s.check(y, hn)
        s.cmd("SCALE", logn, a=a, y0=y, scalar=s.value())
        s.wait()
        s.check(y, hn)
        s.cmd("HALF", logn, a=b, y0=y)
        s.wait()
        s.check(y, hn)
        s.cmd("TB0", logn, a=a, b=b, c=c, d=d, y0=y)
        s.wait()
        s.check(y, hn)
        s.cmd("COPY", logn, a=c, y0=y)
        s.wait()
        s.check(y, hn)
        s.cmd("ADD", logn, a=a, b=b, y0=a)
        s.wait()
        s.check(a, hn)

    s.comment("ldl and leaf normalization")
    for logn in point_logns:
        hn = 1 << (logn - 1)
        used = []
        bases = []
        for _ in range(5):
            base = aligned(rng, logn, used)
            used.append((base, hn))
            bases.append(base)
        g00, g01, g11, d11, l10 = bases
        s.load(g00, [(abs(s.value()) + 1.0, s.value()) for _ in range(hn)])
        s.load(g01, s.poly(hn))
        s.load(g11, s.poly(hn))
        s.cmd("LDL", logn, a=g00, b=g01, c=g11, y0=d11, y1=l10)
        s.wait()
        s.check(d11, hn)
        s.check(l10, hn)
        s.load(g11, [(abs(s.value()), abs(s.value())) for _ in range(hn)])
        s.cmd("LEAF_NORM", logn, a=g11, y0=d11, scalar=abs(s.value()))
        s.wait()
        s.check(d11, hn)

    s.comment("coefficient streams")
    for logn in (1, 2, 5, 9):
        hn = 1 << (logn - 1)
        y0 = aligned(rng, logn)
        s.load_int(logn, y0)
        s.wait()
        s.check(y0, hn)
        a = aligned(rng, logn, [(y0, hn)])
        s.store_rnd(logn, a)
        s.wait()

    s.comment("key region and constant operands")
    for logn in (2, 3, 6):
        hn = 1 << (logn - 1)
        a = aligned(rng, logn)
        y = aligned(rng, logn, [(a, hn)])
        rb = 2 * rng.randrange(0, 64) * hn
        s.region_load(rb, s.poly(hn))
        s.load(a, s.poly(hn))
        s.cmd("CMUL", logn, a=a, b=rb, y0=y, src=(WORK, REGION, WORK))
        s.wait()
        s.check(y, hn)
        s.cmd("TB0", logn, a=rb, b=a, c=y, d=a, y0=y, src=(REGION, WORK, WORK))
        s.wait()
        s.check(y, hn)
        tw = rng.randrange(0, 1024 // hn) * hn
        s.cmd("CMULJ", logn, a=a, b=tw, y0=y, src=(WORK, CONST, WORK))
        s.wait()
        s.check(y, hn)
        out = 2 * rng.randrange(64, 128) * hn
        s.cmd("COPY", logn, a=y, y0=out, dst=REGION)
        s.wait()
        s.region_check(out, hn)
        s.cmd("SCALE", logn, a=rb, y0=out, scalar=s.value(), src=(REGION, WORK, WORK), dst=REGION)
        s.wait()
        s.region_check(out, hn)

    s.comment("single-entry operand from an odd region entry")
    a = aligned(rng, 1)
    y = aligned(rng, 1, [(a, 1)])
    rb = 2 * rng.randrange(300, 400)
    s.region_load(rb, s.poly(2))
    s.load(a, s.poly(1))
    s.cmd("CMUL", 1, a=a, b=rb + 1, y0=y, src=(WORK, REGION, WORK))
    s.wait()
    s.check(y, 1)

    s.comment("back to back passes, dependent and independent")
    logn = 7
    hn = 1 << (logn - 1)
    p = aligned(rng, logn)
    q = aligned(rng, logn, [(p, hn)])
    r = aligned(rng, logn, [(p, hn), (q, hn)])
    s.load(p, s.poly(hn))
    s.load(q, s.poly(hn))
    s.cmd("FFT", logn, a=p)
    s.cmd("CMUL", logn, a=p, b=q, y0=r)
    s.cmd("IFFT", logn, a=r)
    s.cmd("ADD", logn, a=q, b=q, y0=q)
    s.cmd("SPLIT", logn, a=p, y0=r, y1=r + hn // 2)
    s.wait()
    s.check(p, hn)
    s.check(q, hn)
    s.check(r, hn)

    s.comment("dependent passes back to back: read after write at row distance 0, 1 and 2, ahead and behind")
    for logn in (4, 7):
        hn = 1 << (logn - 1)
        for dist in (0, 1, 2):
            for sign in (1, -1):
                # two entries are one row at two pipes and two rows at one
                off = 2 * dist * sign
                area = aligned(rng, logn + 2)
                y = area + hn
                a = aligned(rng, logn, [(area, 4 * hn)])
                b = aligned(rng, logn, [(area, 4 * hn), (a, hn)])
                z = aligned(rng, logn, [(area, 4 * hn), (a, hn), (b, hn)])
                s.load(a, s.poly(hn))
                s.load(b, s.poly(hn))
                s.load(area, s.poly(4 * hn))
                s.cmd("ADD", logn, a=a, b=b, y0=y)
                s.cmd("CMUL", logn, a=y + off, b=a, y0=z)
                s.cmd("SUB", logn, a=z, b=y - off, y0=b)
                s.wait()
                s.check(y - 4, hn + 8)
                s.check(z, hn)
                s.check(b, hn)
        # rows written ascending and read in butterfly and split order
        area = aligned(rng, logn + 1)
        u = aligned(rng, logn, [(area, 2 * hn)])
        s.load(area, s.poly(2 * hn))
        s.load(u, s.poly(hn))
        s.cmd("CMULJ", logn, a=u, b=area, y0=area)
        s.cmd("FFT", logn, a=area)
        s.cmd("IFFT", logn, a=area)
        s.cmd("SPLIT", logn, a=area, y0=area + hn, y1=area + hn + hn // 2)
        s.cmd("MERGE", logn, a=area + hn, b=area + hn + hn // 2, y0=u)
        s.cmd("HALF", logn, a=u, y0=area + hn)
        s.wait()
        s.check(area, 2 * hn)
        s.check(u, hn)
        # leaf reads right behind the pass that writes the entries
        s.cmd("ADD", logn, a=u, b=area, y0=area + hn)
        s.check(area + hn, 4)
        s.check(area + 2 * hn - 2, 2)
        s.wait()

    s.comment("leaf port traffic during a butterfly pass")
    logn = 10
    hn = 1 << (logn - 1)
    p = aligned(rng, logn)
    q = aligned(rng, logn, [(p, hn)])
    s.load(p, s.poly(hn))
    s.load(q, s.poly(hn))
    s.cmd("FFT", logn, a=p)
    regions = sorted(s.region)
    for k in range(0, hn, max(1, hn // 64)):
        e = (s.value(), s.value())
        s.load(q + k, [e])
        s.check(q + k, 1)
        entry = regions[k % len(regions)]
        e = s.region[entry]
        s.lines.append("E %d %016x %016x" % (entry, bits(e[0]), bits(e[1])))
    s.wait()
    s.check(p, hn)
    s.check(q, hn)

    s.comment("flush in the middle of a pass, then the same pass again")
    logn = 9
    hn = 1 << (logn - 1)
    p = aligned(rng, logn)
    data = s.poly(hn)
    s.load(p, data)
    s.tag = (s.tag + 1) & 0xFF
    s.lines.append("C %d %d 0 0 0 0 %d 0 0 0 0 0 %016x %d" % (OPS["FFT"], logn, p, 0, s.tag))
    s.lines.append("F %d" % 300)
    s.load(p, data)
    s.cmd("FFT", logn, a=p)
    s.wait()
    s.check(p, hn)

    s.comment("flush while dependent passes are queued and chained, then the chain again")
    logn = 7
    hn = 1 << (logn - 1)
    a = aligned(rng, logn)
    b = aligned(rng, logn, [(a, hn)])
    y = aligned(rng, logn, [(a, hn), (b, hn)])
    z = aligned(rng, logn, [(a, hn), (b, hn), (y, hn)])
    data_a = s.poly(hn)
    data_b = s.poly(hn)
    s.load(a, data_a)
    s.load(b, data_b)
    for op, x0, x1, out in (("ADD", a, b, y), ("CMUL", y, a, z), ("SUB", z, y, y)):
        s.tag = (s.tag + 1) & 0xFF
        s.lines.append("C %d %d 0 0 0 0 %d %d 0 0 %d 0 %016x %d" % (OPS[op], logn, x0, x1, out, 0, s.tag))
    s.lines.append("F %d" % 40)
    s.load(a, data_a)
    s.load(b, data_b)
    s.cmd("ADD", logn, a=a, b=b, y0=y)
    s.cmd("CMUL", logn, a=y, b=a, y0=z)
    s.cmd("SUB", logn, a=z, b=y, y0=y)
    s.wait()
    s.check(y, hn)
    s.check(z, hn)

    s.comment("two flushes close together while divisions are in flight, then the pass again")
    logn = 6
    hn = 1 << (logn - 1)
    used = []
    bases = []
    for _ in range(5):
        base = aligned(rng, logn, used)
        used.append((base, hn))
        bases.append(base)
    g00, g01, g11, d11, l10 = bases
    s.load(g00, [(abs(s.value()) + 1.0, s.value()) for _ in range(hn)])
    s.load(g01, s.poly(hn))
    s.load(g11, s.poly(hn))
    s.tag = (s.tag + 1) & 0xFF
    s.lines.append("C %d %d 0 0 0 0 %d %d %d 0 %d %d %016x %d" % (
        OPS["LDL"], logn, g00, g01, g11, d11, l10, 0, s.tag))
    s.lines.append("F %d" % 120)
    s.lines.append("F %d" % 3)
    s.cmd("LDL", logn, a=g00, b=g01, c=g11, y0=d11, y1=l10)
    s.wait()
    s.check(d11, hn)
    s.check(l10, hn)

    s.comment("leaf reads back to back during a butterfly pass")
    logn = 10
    hn = 1 << (logn - 1)
    p = aligned(rng, logn)
    q = aligned(rng, logn, [(p, hn)])
    s.load(p, s.poly(hn))
    s.load(q, s.poly(hn))
    s.cmd("FFT", logn, a=p)
    s.check(q, hn)
    s.wait()
    s.check(p, hn)

    s.comment("flush while key-region reads are outstanding, then the pass again")
    logn = 6
    hn = 1 << (logn - 1)
    a = aligned(rng, logn)
    y = aligned(rng, logn, [(a, hn)])
    rb = 2 * rng.randrange(0, 64) * hn
    s.region_load(rb, s.poly(hn))
    s.load(a, s.poly(hn))
    for delay in range(0, 12):
        s.tag = (s.tag + 1) & 0xFF
        s.lines.append("C %d %d %d %d %d %d %d %d 0 0 %d 0 %016x %d" % (
            OPS["CMUL"], logn, WORK, REGION, WORK, WORK, a, rb, y, 0, s.tag))
        s.lines.append("F %d" % delay)
    s.cmd("CMUL", logn, a=a, b=rb, y0=y, src=(WORK, REGION, WORK))
    s.wait()
    s.check(y, hn)

    s.comment("clear of a range and of the whole memory")
    s.cmd("CLEAR", 0, a=5)
    s.cmd("CLEAR", 4, a=48)
    s.wait()
    s.check(0, 80)
    s.cmd("CLEAR", MAX_LOGN + 2, a=0)
    s.lines.append("T %d %d" % (WORK_ENTRIES // 4, 4))
    s.wait()
    s.check(0, WORK_ENTRIES)

    keygen_passes(s)
    s.lines.append("END")
    return s


def spread(rng, count):
    """Integers as binary64 over a wide range of sizes, as the approximations are."""
    return [float(rng.randint(-(1 << 52), 1 << 52) >> rng.randint(0, 50)) for _ in range(count)]


def keygen_passes(s):
    rng = s.rng
    logns = list(range(1, MAX_LOGN + 1))
    limit = keygen.K_LIMIT
    below = math.nextafter(limit, 0.0)

    s.comment("binary64 stream into the work memory")
    specials = [-0.0, math.inf, -math.inf, QNAN, from_bits(0x7FF0000000001234),
                from_bits(0xFFF8000000000abc), 5e-324, -2.2250738585072009e-308, 1.7976931348623157e308]
    for logn in logns:
        n = 1 << logn
        a = aligned(rng, logn)
        coefs = [s.value() for _ in range(n)]
        for v in rng.sample(specials, min(n, 3)):
            coefs[rng.randrange(n)] = v
        s.load_f64(logn, a, coefs)
        s.wait()
        s.check(a, n // 2)

    s.comment("divisions of a scalar by the real parts")
    for logn in logns:
        hn = 1 << (logn - 1)
        a = aligned(rng, logn)
        y = aligned(rng, logn, [(a, hn)])
        entries = s.poly(hn)
        for k in rng.sample(range(hn), min(hn, 2)):
            entries[k] = (rng.choice([0.0, -0.0, QNAN, math.inf, 5e-324]), entries[k][1])
        s.load(a, entries)
        scalar = rng.choice([1.0, keygen.Q_SQUARED, s.value()])
        s.cmd("RDIV", logn, a=a, y0=y, scalar=scalar)
        s.wait()
        if logn == MAX_LOGN:
            s.lines.append("T 0 %d" % (hn * DIV_CYCLES + 64))
        s.check(y, hn)

    s.comment("scaling by the real parts of a second polynomial")
    for logn in logns:
        hn = 1 << (logn - 1)
        a = aligned(rng, logn)
        b = aligned(rng, logn, [(a, hn)])
        y = aligned(rng, logn, [(a, hn), (b, hn)])
        s.load(a, s.poly(hn))
        s.load(b, s.poly(hn))
        s.cmd("VSCALE", logn, a=a, b=b, y0=y)
        s.wait()
        s.check(y, hn)
        s.cmd("VSCALE", logn, a=a, b=b, y0=a)
        s.wait()
        s.check(a, hn)

    s.comment("scaled and range-checked rounding of the factors")
    for logn in logns:
        n = 1 << logn
        hn = n // 2
        for case in ("in range", "limit", "special", "lower half", "upper half", "rounded product"):
            a = aligned(rng, logn)
            e = rng.randint(-30, 60)
            scalar = math.ldexp(1.0, -e)
            coefs = []
            for _ in range(n):
                base = rng.randint(-(1 << 30), 1 << 30) >> rng.randint(0, 30)
                frac = rng.choice([0.0, 0.5, -0.5, 0.25, rng.random()])
                coefs.append(math.ldexp(base + frac, e))
            if case == "limit":
                # just inside the limit on both signs, and exactly on it once
                places = rng.sample(range(n), min(n, 3))
                values = [math.ldexp(below, e), math.ldexp(-below, e),
                          math.ldexp(rng.choice([limit, -limit]), e)]
                for k, v in zip(places, values):
                    coefs[k] = v
            elif case == "special":
                coefs[rng.randrange(n)] = rng.choice([QNAN, math.inf, -math.inf, math.ldexp(1.0, e + 40)])
            elif case in ("lower half", "upper half"):
                # the flag of the real parts must last through the imaginary parts, and the reverse
                low = 0 if case == "lower half" else hn
                coefs[low + rng.randrange(hn)] = math.ldexp(rng.choice([limit, -limit]), e)
            elif case == "rounded product":
                scalar = s.value()
                coefs = [rng.gauss(0.0, 1e6) for _ in range(n)]
            s.load(a, [(coefs[k], coefs[k + hn]) for k in range(hn)])
            s.store_k(logn, a, scalar)
            s.wait()
            s.check(a, hn)

    s.comment("a raised flag is not carried to the next completions")
    a = aligned(rng, 3)
    s.load(a, [(math.inf, 1.0)] + s.poly(3))
    s.store_k(3, a, 1.0)
    s.cmd("FFT", 1, a=a)
    s.cmd("COPY", 3, a=a, y0=aligned(rng, 3, [(a, 4)]))
    s.wait()
    s.store_rnd(2, aligned(rng, 2, [(a, 4)]))
    s.wait()

    s.comment("gram-schmidt sums on either side of the bound, and comparisons")
    for logn in logns:
        n = 1 << logn
        hn = n // 2
        sigma = 1.17 * math.sqrt(12289 / (2 * n))
        found = {}
        for _ in range(400):
            factor = rng.uniform(0.6, 1.6)
            f = [round(rng.gauss(0.0, sigma * factor)) for _ in range(n)]
            g = [round(rng.gauss(0.0, sigma * factor)) for _ in range(n)]
            if not any(f) or not any(g):
                continue
            gs = keygen.gram_schmidt_sum(f, g, logn)
            side = gs <= keygen.GS_BOUND
            if side not in found:
                found[side] = (f, g, gs)
            if len(found) == 2:
                break
        if len(found) != 2:
            raise SystemExit("no candidate on one side of the bound at logn %d" % logn)
        for side in sorted(found):
            f, g, gs = found[side]
            fa = aligned(rng, logn)
            ga = aligned(rng, logn, [(fa, hn)])
            d = aligned(rng, logn, [(fa, hn), (ga, hn)])
            y = aligned(rng, 1, [(fa, hn), (ga, hn), (d, hn)])
            s.load(fa, fpmath.fft(fpmath.from_coefs(f), logn))
            s.load(ga, fpmath.fft(fpmath.from_coefs(g), logn))
            s.cmd("NORM2", logn, a=fa, b=ga, y0=d)
            if logn == MAX_LOGN:
                s.wait()
            got = s.gs_sum(logn, d, y, keygen.Q_SQUARED)
            assert got == gs
            if logn == MAX_LOGN:
                s.wait()
                s.lines.append("T 0 %d" % (hn * DIV_CYCLES + 64))
            assert s.cmp_le(logn, y, keygen.GS_BOUND) == side
            s.wait()
            s.check(d, hn)
            s.check(y, 1)
            s.cmp_le(logn, y, gs)
            s.cmp_le(logn, y, math.nextafter(gs, -math.inf))
            s.cmp_le(logn, y, math.nextafter(gs, math.inf))
            s.wait()

    s.comment("comparisons of signed zeros, infinities and NaN, at even and odd entries")
    cases = [(QNAN, 1.0), (1.0, QNAN), (-0.0, 0.0), (0.0, -0.0), (math.inf, math.inf),
             (-math.inf, -1e308), (1e308, math.inf), (-1.0, -2.0), (5e-324, 0.0), (-5e-324, 0.0)]
    for k, (x, bound) in enumerate(cases):
        a = aligned(rng, 2) + (k & 1)
        s.load(a, [(x, s.value())])
        s.cmp_le(rng.choice(logns), a, bound)
        s.wait()
        if k == 0:
            s.lines.append("T 0 9")

    s.comment("flush while the sum divides, then the sum again")
    logn = 6
    hn = 1 << (logn - 1)
    a = aligned(rng, logn)
    y = aligned(rng, 1, [(a, hn)])
    s.load(a, [(abs(s.value()) + 1.0, 0.0) for _ in range(hn)])
    s.tag = (s.tag + 1) & 0xFF
    s.lines.append("C %d %d 0 0 0 0 %d 0 0 0 %d 0 %016x %d" % (
        OPS["GS_SUM"], logn, a, y, bits(keygen.Q_SQUARED), s.tag))
    s.lines.append("F %d" % 400)
    s.gs_sum(logn, a, y, keygen.Q_SQUARED)
    s.wait()
    s.check(y, 1)

    s.comment("one reduction step, issued back to back")
    for logn in logns:
        n = 1 << logn
        hn = n // 2
        used = []
        bases = []
        for _ in range(8):
            base = aligned(rng, logn, used)
            used.append((base, hn))
            bases.append(base)
        pa, pb, pw, pf, pg, t1, t2, v = bases
        f, g, big_f, big_g = (spread(rng, n) for _ in range(4))
        # the exponent that brings the largest factor near 2^20
        probe = Script(0)
        probe.work = list(s.work)
        for pol, base in ((f, pa), (g, pb), (big_f, pf), (big_g, pg)):
            probe.put(WORK, base, fpmath.from_coefs([int(x) for x in pol]))
        for run in (probe, s):
            if run is s:
                for pol, base in ((f, pa), (g, pb)):
                    s.load_f64(logn, base, pol)
            if logn > 1:
                run.cmd("FFT", logn, a=pa)
                run.cmd("FFT", logn, a=pb)
            run.cmd("NORM2", logn, a=pa, b=pb, y0=pw)
            run.cmd("RDIV", logn, a=pw, y0=pw, scalar=1.0)
            if run is s:
                for pol, base in ((big_f, pf), (big_g, pg)):
                    s.load_f64(logn, base, pol)
            if logn > 1:
                run.cmd("FFT", logn, a=pf)
                run.cmd("FFT", logn, a=pg)
            run.cmd("CMULJ", logn, a=pf, b=pa, y0=t1)
            run.cmd("CMULJ", logn, a=pg, b=pb, y0=t2)
            run.cmd("ADD", logn, a=t1, b=t2, y0=v)
            run.cmd("VSCALE", logn, a=v, b=pw, y0=v)
            if logn > 1:
                run.cmd("IFFT", logn, a=v)
            if run is probe:
                top = max(abs(x) for x in fpmath.to_coefs(probe.get(WORK, v, hn)))
                exponent = math.frexp(top)[1] - 20 if top > 0.0 and math.isfinite(top) else 0
                probe.lines = []
        s.store_k(logn, v, math.ldexp(1.0, -exponent))
        s.wait()
        s.check(pw, hn)
        s.check(v, hn)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=4041)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    script = build(args.seed)
    with open(os.path.join(args.out, "fft_script.txt"), "w") as f:
        f.write("\n".join(script.lines) + "\n")
    with open(os.path.join(args.out, "twiddles.hex"), "w") as f:
        for re, im in fpmath.twiddles():
            f.write("%016x%016x\n" % (bits(re), bits(im)))
    print("fft vectors: %d commands, %d lines" % (script.cmds, len(script.lines)))


if __name__ == "__main__":
    main()
