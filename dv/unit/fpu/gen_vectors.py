#!/usr/bin/env python3
"""Writes the rf_fpu unit-test vectors with expected values from softfloatpy.

Each scalar class mixes directed cases (ties, subnormal operands and results,
underflow to zero, overflow to infinity, signed zeros, NaN) with random operands
drawn on a fixed seed. Complex opcodes are checked against their formulas built
from the same single-rounded softfloat operations, and every complex vector is
also recomputed with the reference model's float helpers (rfmodel.fpmath), which
must agree bit for bit before any vector is written.
"""

import argparse
import math
import os
import random
import struct
import sys

import softfloatpy as sf

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from rfmodel import fpmath  # noqa: E402

RNE = sf.RoundingMode.NEAR_EVEN
FLOOR = sf.RoundingMode.MIN

OPS = {
    "BFLY": 0, "IBFLY": 1, "SPLIT": 2, "CMUL": 3, "CMULJ": 4, "ADDSUB": 5,
    "SCALE": 6, "SCALEJ": 7, "HALF": 8, "TB0": 9, "NORM2": 10, "LSPLIT": 11,
    "LMERGE": 12, "PASS": 13,
}
DIV_OPS = {"DIV": 0, "SQRT": 1, "I2F": 2, "F2I_RNE": 3, "FLOOR": 4, "CMP_LE": 5}

MASK64 = (1 << 64) - 1
SIGN = 1 << 63
POS_INF = 0x7FF0000000000000
NEG_INF = 0xFFF0000000000000
QNAN = 0x7FF8000000000000
SNAN = 0x7FF0000000000001
MAX_NORMAL = 0x7FEFFFFFFFFFFFFF
MIN_NORMAL = 0x0010000000000000
MAX_SUB = 0x000FFFFFFFFFFFFF
ONE = 0x3FF0000000000000


def to_sf(bits):
    return sf.Float64.from_bytes(bits.to_bytes(8, "big"))


def to_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def add(x, y):
    return to_bits(sf.f64_add(to_sf(x), to_sf(y)))


def sub(x, y):
    return to_bits(sf.f64_sub(to_sf(x), to_sf(y)))


def mul(x, y):
    return to_bits(sf.f64_mul(to_sf(x), to_sf(y)))


def div(x, y):
    return to_bits(sf.f64_div(to_sf(x), to_sf(y)))


def sqrt(x):
    return to_bits(sf.f64_sqrt(to_sf(x)))


def neg(x):
    return x ^ SIGN


def half(x):
    return mul(x, 0x3FE0000000000000)


def make(sign, exp, frac):
    return (sign << 63) | (exp << 52) | frac


def cmul(a, b):
    return (sub(mul(a[0], b[0]), mul(a[1], b[1])), add(mul(a[0], b[1]), mul(a[1], b[0])))


def conj(a):
    return (a[0], neg(a[1]))


def cadd(a, b):
    return (add(a[0], b[0]), add(a[1], b[1]))


def csub(a, b):
    return (sub(a[0], b[0]), sub(a[1], b[1]))


ZERO = (0, 0)


def expect(op, a, b, c, t):
    if op == "BFLY":
        p = cmul(b, c)
        return cadd(a, p), csub(a, p)
    if op == "IBFLY":
        return cadd(a, b), cmul(csub(a, b), conj(c))
    if op == "SPLIT":
        s = cadd(a, b)
        d = cmul(csub(a, b), conj(c))
        return (half(s[0]), half(s[1])), (half(d[0]), half(d[1]))
    if op == "CMUL":
        return cmul(a, b), ZERO
    if op == "CMULJ":
        return cmul(a, conj(b)), ZERO
    if op == "ADDSUB":
        return cadd(a, b), csub(a, b)
    if op == "SCALE":
        s = c[0]
        return (mul(a[0], s), mul(a[1], s)), (mul(b[0], s), mul(b[1], s))
    if op == "SCALEJ":
        s = c[0]
        return (mul(a[0], s), neg(mul(a[1], s))), (mul(b[0], s), neg(mul(b[1], s)))
    if op == "HALF":
        return (half(a[0]), half(a[1])), (half(b[0]), half(b[1]))
    if op == "TB0":
        return cadd(cmul(csub(a, b), c), t), ZERO
    if op == "NORM2":
        total = add(add(mul(a[0], a[0]), mul(a[1], a[1])), add(mul(b[0], b[0]), mul(b[1], b[1])))
        return (total, 0), ZERO
    if op == "LSPLIT":
        k = c[0]
        return (mul(add(a[0], a[1]), k), mul(sub(a[1], a[0]), k)), (half(b[0]), half(b[1]))
    if op == "LMERGE":
        k = c[0]
        c_re = mul(sub(b[0], b[1]), k)
        c_im = mul(add(b[0], b[1]), k)
        return (add(a[0], c_re), add(a[1], c_im)), (sub(a[0], c_re), sub(a[1], c_im))
    if op == "PASS":
        return a, b
    raise ValueError(op)


def to_float(bits):
    return struct.unpack("<d", struct.pack("<Q", bits))[0]


def from_float(value):
    return struct.unpack("<Q", struct.pack("<d", value))[0]


def model_expect(op, a, b, c, t):
    """The same opcode written with rfmodel.fpmath on Python floats."""
    a, b, c, t = [(to_float(v[0]), to_float(v[1])) for v in (a, b, c, t)]
    zero = (0.0, 0.0)
    if op == "BFLY":
        p = fpmath.cmul(b, c)
        return fpmath.cadd(a, p), fpmath.csub(a, p)
    if op == "IBFLY":
        return fpmath.cadd(a, b), fpmath.cmulj(fpmath.csub(a, b), c)
    if op == "SPLIT":
        return fpmath.chalf(fpmath.cadd(a, b)), fpmath.chalf(fpmath.cmulj(fpmath.csub(a, b), c))
    if op == "CMUL":
        return fpmath.cmul(a, b), zero
    if op == "CMULJ":
        return fpmath.cmulj(a, b), zero
    if op == "ADDSUB":
        return fpmath.cadd(a, b), fpmath.csub(a, b)
    if op == "SCALE":
        return fpmath.poly_scale([a, b], c[0])
    if op == "SCALEJ":
        y0, y1 = fpmath.poly_scale([a, b], c[0])
        return fpmath.conj(y0), fpmath.conj(y1)
    if op == "HALF":
        return fpmath.chalf(a), fpmath.chalf(b)
    if op == "TB0":
        return fpmath.tb0([t], [a], [b], [c])[0], zero
    if op == "NORM2":
        return (fpmath.add(fpmath.norm2(a)[0], fpmath.norm2(b)[0]), 0.0), zero
    if op == "LSPLIT":
        k = c[0]
        return ((fpmath.mul(fpmath.add(a[0], a[1]), k), fpmath.mul(fpmath.sub(a[1], a[0]), k)),
                fpmath.chalf(b))
    if op == "LMERGE":
        k = c[0]
        c_re = fpmath.mul(fpmath.sub(b[0], b[1]), k)
        c_im = fpmath.mul(fpmath.add(b[0], b[1]), k)
        return ((fpmath.add(a[0], c_re), fpmath.add(a[1], c_im)),
                (fpmath.sub(a[0], c_re), fpmath.sub(a[1], c_im)))
    if op == "PASS":
        return a, b
    raise ValueError(op)


def same_word(bits, value):
    if math.isnan(value):
        return ((bits >> 52) & 0x7FF) == 0x7FF and (bits & ((1 << 52) - 1)) != 0
    return bits == from_float(value)


class Operands:
    def __init__(self, rng):
        self.rng = rng

    def bits(self):
        return self.rng.getrandbits(64)

    def subnormal(self):
        return make(self.rng.getrandbits(1), 0, self.rng.getrandbits(52))

    def near(self, low, high):
        return make(self.rng.getrandbits(1), self.rng.randrange(low, high), self.rng.getrandbits(52))

    def special(self):
        return self.rng.choice([0, SIGN, POS_INF, NEG_INF, QNAN, SNAN, 1, SIGN | 1, MAX_SUB,
                                MIN_NORMAL, MAX_NORMAL, ONE, neg(ONE)])

    def scalar(self):
        kind = self.rng.randrange(8)
        if kind == 0:
            return self.bits()
        if kind == 1:
            return self.subnormal()
        if kind == 2:
            return self.near(1, 64)
        if kind == 3:
            return self.near(1980, 2047)
        if kind == 4:
            return self.special()
        return self.near(1000, 1050)

    def moderate(self):
        # values in the range the FFT datapath sees, with the odd special
        if self.rng.random() < 0.04:
            return self.scalar()
        return self.near(1010, 1040)

    def related(self, x):
        # an operand close to x so additions cancel or tie
        kind = self.rng.randrange(4)
        if kind == 0:
            return x ^ self.rng.getrandbits(4)
        if kind == 1:
            return neg(x ^ self.rng.getrandbits(4))
        if kind == 2:
            exp = (x >> 52) & 0x7FF
            shift = self.rng.randrange(0, 60)
            return make(self.rng.getrandbits(1), max(exp - shift, 0), self.rng.getrandbits(52))
        return make((x >> 63) ^ 1, (x >> 52) & 0x7FF, self.rng.getrandbits(52))


def add_directed():
    pairs = [
        (ONE, 0x3CA0000000000000),          # 1 + 2^-53 ties to 1
        (0x3FF0000000000001, 0x3CA0000000000000),  # ties up to even
        (ONE, 0x3CB8000000000000),          # 1 + 1.5 ulp
        (ONE, neg(0x3C90000000000000)),     # 1 - 2^-54
        (MAX_SUB, 1), (MIN_NORMAL, neg(1)), (1, 1), (SIGN | 1, 1), (1, SIGN | 1),
        (MIN_NORMAL, neg(MAX_SUB)), (0x0010000000000003, neg(MIN_NORMAL)),
        (MAX_NORMAL, MAX_NORMAL), (MAX_NORMAL, 0x7C90000000000000),
        (MAX_NORMAL, 0x7C8FFFFFFFFFFFFF), (neg(MAX_NORMAL), neg(0x7C90000000000000)),
        (0, 0), (0, SIGN), (SIGN, 0), (SIGN, SIGN), (ONE, neg(ONE)), (neg(ONE), ONE),
        (POS_INF, ONE), (POS_INF, NEG_INF), (NEG_INF, POS_INF), (POS_INF, POS_INF),
        (QNAN, ONE), (ONE, SNAN), (QNAN, POS_INF), (SIGN | QNAN, 0),
        (0x4340000000000000, ONE),          # 2^54 + 1
        (0x4340000000000000, 0x4000000000000000),
        (0x4330000000000000, neg(0x3FE0000000000000)),
        (ONE, 0x0000000000000001), (ONE, neg(0x0000000000000001)),
    ]
    return pairs


def mul_directed(rng):
    pairs = [
        (ONE, ONE), (MIN_NORMAL, 0x3FE0000000000000), (1, 0x3FE0000000000000),
        (3, 0x3FE0000000000000), (1, 0x3FE8000000000000), (1, ONE), (MAX_SUB, 0x4000000000000000),
        (0x3FEFFFFFFFFFFFFF, MIN_NORMAL),   # ties up into the smallest normal
        (MAX_NORMAL, 0x4000000000000000), (MAX_NORMAL, 0x3FF0000000000001),
        (MIN_NORMAL, MIN_NORMAL), (1, 1), (1, neg(0x3CA0000000000000)),
        (0, POS_INF), (SIGN, POS_INF), (POS_INF, SIGN), (NEG_INF, NEG_INF), (SIGN, ONE),
        (SIGN, SIGN), (0, neg(ONE)), (QNAN, 0), (ONE, SNAN), (POS_INF, ONE),
        (MAX_NORMAL, MAX_NORMAL), (MAX_SUB, MAX_SUB), (1, MAX_NORMAL),
    ]
    # exact ties at the normal rounding point: odd products of exactly 54 bits
    while len(pairs) < 140:
        m1 = rng.getrandbits(27) | (1 << 26) | 1
        m2 = rng.getrandbits(28) | (1 << 27) | 1
        if (m1 * m2).bit_length() != 54:
            continue
        e1 = rng.randrange(-300, 300)
        e2 = rng.randrange(-300, 300)
        pairs.append((to_bits(sf.Float64.from_float(float(m1) * 2.0 ** e1)),
                      to_bits(sf.Float64.from_float(float(m2) * 2.0 ** e2)) ^ (rng.getrandbits(1) << 63)))
    # ties on the subnormal grid: odd products scaled to 2^-1075
    while len(pairs) < 240:
        m1 = rng.getrandbits(26) | 1
        m2 = rng.getrandbits(26) | 1
        e1 = rng.randrange(-1000, -75)
        e2 = -1075 - e1
        x = sf.Float64.from_float(float(m1) * 2.0 ** e1)
        y = sf.Float64.from_float(float(m2) * 2.0 ** e2)
        pairs.append((to_bits(x), to_bits(y)))
    # products straddling the underflow and overflow thresholds
    for _ in range(200):
        e1 = rng.randrange(1, 2047)
        target = rng.choice([rng.randrange(-60, 4), rng.randrange(2040, 2052)])
        e2 = min(max(target - e1 + 1023, 0), 2046)
        pairs.append((make(rng.getrandbits(1), e1, rng.getrandbits(52)),
                      make(rng.getrandbits(1), e2, rng.getrandbits(52))))
    return pairs


def pipe_vectors(rng):
    gen = Operands(rng)
    vectors = []

    def push(op, a, b, c=(0, 0), t=(0, 0), cls="random"):
        y0, y1 = expect(op, a, b, c, t)
        vectors.append((op, a, b, c, t, y0, y1, cls))

    # scalar add and subtract through ADDSUB: four checks per vector
    directed = add_directed()
    for x, y in directed:
        push("ADDSUB", (x, y), (y, x), cls="add_directed")
    for _ in range(400):
        # random ties: the second operand sits half an ulp from the first
        x = gen.near(1, 2046)
        exp = (x >> 52) & 0x7FF
        offset = make(rng.getrandbits(1), max(exp - 53, 0), rng.choice([0, 1 << 51, 3 << 50]))
        push("ADDSUB", (x, offset), (gen.scalar(), gen.related(x)), cls="add_tie")
    for _ in range(3000):
        x = gen.scalar()
        z = gen.scalar()
        push("ADDSUB", (x, z), (gen.related(x), gen.related(z) if rng.random() < 0.5 else gen.scalar()),
             cls="add_random")

    # scalar multiply through SCALE, the directed operand pair in a.re and the scale
    for x, y in mul_directed(rng):
        push("SCALE", (x, gen.scalar()), (gen.scalar(), gen.scalar()), (y, 0), cls="mul_directed")
    for _ in range(3000):
        push("SCALE", (gen.scalar(), gen.scalar()), (gen.scalar(), gen.scalar()), (gen.scalar(), 0),
             cls="mul_random")

    # halving, exact except on subnormal results
    halves = [0, SIGN, 1, SIGN | 1, 3, MAX_SUB, MIN_NORMAL, MIN_NORMAL | 1, 0x0010000000000003,
              0x001FFFFFFFFFFFFF, 0x0020000000000000, POS_INF, NEG_INF, QNAN, SNAN, MAX_NORMAL, ONE]
    for i in range(0, len(halves), 4):
        group = (halves[i:i + 4] + [ONE, ONE, ONE])[:4]
        push("HALF", (group[0], group[1]), (group[2], group[3]), cls="half_directed")
    for _ in range(800):
        push("HALF", (gen.scalar(), gen.subnormal()), (gen.near(0, 3), gen.scalar()), cls="half_random")

    # every complex opcode, mostly on moderate values
    def cplx():
        return (gen.moderate(), gen.moderate())

    def wild():
        return (gen.scalar(), gen.scalar())

    for op in OPS:
        for i in range(1000):
            pick = wild if i % 10 == 0 else cplx
            push(op, pick(), pick(), pick(), pick(), cls="complex")

    # the leaf split is ADDSUB then LSPLIT(a - b, a + b) with invsqrt8, the merge is LMERGE with invsqrt2
    invsqrt2 = from_float(fpmath.invsqrt2())
    invsqrt8 = half(invsqrt2)
    for _ in range(300):
        a = cplx()
        b = cplx()
        push("ADDSUB", a, b, cls="leaf")
        total, diff = vectors[-1][5], vectors[-1][6]
        push("LSPLIT", diff, total, (invsqrt8, 0), cls="leaf")
        w = vectors[-1][6] + vectors[-1][5]
        model = fpmath.lsplit((to_float(a[0]), to_float(a[1])), (to_float(b[0]), to_float(b[1])))
        if not all(same_word(x, y) for x, y in zip(w, model)):
            raise SystemExit("leaf split disagrees with rfmodel.fpmath.lsplit for %r %r" % (a, b))
        a = cplx()
        b = cplx()
        push("LMERGE", a, b, (invsqrt2, 0), cls="leaf")
        model = fpmath.lmerge((to_float(a[0]), to_float(a[1])), (to_float(b[0]), to_float(b[1])))
        words = vectors[-1][5] + vectors[-1][6]
        if not all(same_word(x, y) for x, y in zip(words, model[0] + model[1])):
            raise SystemExit("leaf merge disagrees with rfmodel.fpmath.lmerge for %r %r" % (a, b))

    # every complex vector once more through the reference model
    for op, a, b, c, t, y0, y1, cls in vectors:
        if cls not in ("complex", "leaf"):
            continue
        m0, m1 = model_expect(op, a, b, c, t)
        if not all(same_word(x, y) for x, y in zip(y0 + y1, m0 + m1)):
            raise SystemExit("%s disagrees with rfmodel.fpmath for %r" % (op, (a, b, c, t)))
    return vectors


def div_vectors(rng):
    gen = Operands(rng)
    vectors = []

    def push(op, a, b, y, cls):
        vectors.append((op, a, b, y & MASK64, cls))

    def push_div(a, b, cls):
        push("DIV", a, b, div(a, b), cls)

    def push_sqrt(a, cls):
        push("SQRT", a, 0, sqrt(a), cls)

    specials = [0, SIGN, POS_INF, NEG_INF, QNAN, SNAN, ONE, neg(ONE), 1, MAX_SUB, MIN_NORMAL, MAX_NORMAL]
    for a in specials:
        for b in specials:
            push_div(a, b, "div_special")
    for a, b in [(ONE, 0x4008000000000000), (1, 0x4000000000000000), (3, 0x4000000000000000),
                 (5, 0x4000000000000000), (1, 0x4010000000000000), (3, 0x4010000000000000),
                 (MIN_NORMAL, 0x4000000000000000), (0x0010000000000001, 0x4000000000000000),
                 (MAX_NORMAL, 0x3FE0000000000000), (ONE, MAX_NORMAL), (MAX_SUB, MAX_NORMAL),
                 (MAX_NORMAL, MAX_SUB), (1, 0x43E0000000000000), (ONE, 1)]:
        push_div(a, b, "div_directed")
    # exact quotients and quotients that land on the subnormal grid
    for _ in range(300):
        q = gen.near(1, 2046)
        b = gen.near(900, 1100)
        a = mul(q, b)
        push_div(a, b, "div_exact")
    for _ in range(400):
        a = gen.near(0, 120)
        b = gen.near(1000, 1100)
        push_div(a, b, "div_underflow")
    for _ in range(3000):
        push_div(gen.scalar(), gen.scalar(), "div_random")
    for _ in range(500):
        m = add(mul(gen.moderate(), gen.moderate()), mul(gen.moderate(), gen.moderate()))
        push_div(ONE, m, "div_ldl")

    for a in specials + [0x4000000000000000, 0x4010000000000000, 0x4022000000000000, 0x0000000000000004,
                         0x0000000000000002, neg(1), 0x7FE0000000000000]:
        push_sqrt(a, "sqrt_directed")
    for _ in range(300):
        root = gen.near(500, 1500) & ~((1 << 26) - 1)
        push_sqrt(mul(root, root), "sqrt_square")
    for _ in range(3000):
        kind = rng.randrange(3)
        x = gen.scalar() if kind == 0 else (gen.subnormal() if kind == 1 else gen.near(0, 2047))
        push_sqrt(x & ~SIGN if rng.random() < 0.9 else x, "sqrt_random")

    def push_i2f(value, cls):
        bits = value & MASK64
        push("I2F", bits, 0, to_bits(sf.i64_to_f64(sf.Int64.from_int(value))), cls)

    for v in [0, 1, -1, 2, (1 << 63) - 1, -(1 << 63), (1 << 53) + 1, (1 << 53) + 3, (1 << 54) + 2,
              (1 << 54) + 6, -((1 << 53) + 1), (1 << 62) + (1 << 9), (1 << 62) + (3 << 9)]:
        push_i2f(v, "i2f_directed")
    for _ in range(2000):
        width = rng.randrange(1, 65)
        value = rng.getrandbits(width)
        push_i2f(value - (1 << 63) if value >= (1 << 63) else (value if rng.random() < 0.5 else -value),
                 "i2f_random")

    def to_int(bits, mode):
        return sf.f64_to_i64(to_sf(bits), mode, False).to_int()

    conv_directed = [0, SIGN, 0x3FE0000000000000, 0xBFE0000000000000, 0x3FF8000000000000,
                     0xBFF8000000000000, 0x4004000000000000, 0xC004000000000000, 0x3FDFFFFFFFFFFFFF,
                     0x4330000000000000, 0x432FFFFFFFFFFFFF, 0x4320000000000001, 0xC320000000000001,
                     0x43E0000000000000, 0x43DFFFFFFFFFFFFF, 0xC3E0000000000000, 0xC3E0000000000001,
                     POS_INF, NEG_INF, QNAN, SNAN, SIGN | QNAN, 1, SIGN | 1, MAX_NORMAL, neg(MAX_NORMAL)]
    for x in conv_directed:
        push("F2I_RNE", x, 0, to_int(x, RNE), "f2i_directed")
        push("FLOOR", x, 0, to_int(x, FLOOR), "floor_directed")
    for _ in range(2000):
        x = gen.near(1000, 1095) if rng.random() < 0.9 else gen.scalar()
        if rng.random() < 0.2:
            # exact halves
            x = to_bits(sf.Float64.from_float(rng.randrange(-(1 << 20), 1 << 20) + 0.5))
        push("F2I_RNE", x, 0, to_int(x, RNE), "f2i_random")
        x = gen.near(1000, 1095) if rng.random() < 0.9 else gen.scalar()
        push("FLOOR", x, 0, to_int(x, FLOOR), "floor_random")

    def push_cmp(a, b, cls):
        push("CMP_LE", a, b, 1 if sf.f64_le_quiet(to_sf(a), to_sf(b)) else 0, cls)

    for a in specials:
        for b in specials:
            push_cmp(a, b, "cmp_special")
    for _ in range(2000):
        a = gen.scalar()
        b = gen.related(a) if rng.random() < 0.5 else gen.scalar()
        push_cmp(a, b, "cmp_random")

    rng.shuffle(vectors)
    return vectors


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=20251)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    classes = []

    def cls_id(name):
        if name not in classes:
            classes.append(name)
        return classes.index(name)

    rng = random.Random(args.seed)
    with open(os.path.join(args.out, "pipe_vectors.txt"), "w") as out:
        for op, a, b, c, t, y0, y1, cls in pipe_vectors(rng):
            words = [OPS[op], *a, *b, *c, *t, *y0, *y1, cls_id(cls)]
            out.write(" ".join("%x" % w for w in words) + "\n")
    with open(os.path.join(args.out, "div_vectors.txt"), "w") as out:
        for op, a, b, y, cls in div_vectors(rng):
            out.write("%x %x %x %x %x\n" % (DIV_OPS[op], a, b, y, cls_id(cls)))
    with open(os.path.join(args.out, "classes.txt"), "w") as out:
        out.write("\n".join(classes) + "\n")


if __name__ == "__main__":
    main()
