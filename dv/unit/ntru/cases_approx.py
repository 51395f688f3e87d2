"""Cases of the pairings, the approximations, the memory clear and the transforms of degree 1
and 2 for the rf_ntru_core testbench.

Expected pairings come from the definitions y[i] = mont(a[2i], a[2i+1]) and
y[j] = mont(a[j >> 1], b[j ^ 1]). At small degrees the generator also checks them against the
field norm and the lift of polynomials evaluated directly, which is the property the solver
relies on. Expected approximations come from rfmodel.keygen.approximate."""

import random
import struct
import sys
from pathlib import Path

import gen_cases as base

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from rfmodel import keygen, schedule  # noqa: E402
from rfmodel.consts import MAX_LOGN, MIN_LOGN  # noqa: E402
from rfmodel.ntru import field_norm, galois_conjugate, lift, poly_mul  # noqa: E402

CODES = {"norm": 8, "lift": 9, "approx": 12, "clear": 13}
WINDOW = schedule.WINDOW_WORDS
DIGIT = base.DIGIT_BITS
MANT = 53
# ready held high, random stalls of the stream, or a stream cut off by a flush
READY, STALL, CUT = 0, 1, 2


def op(script, name, logn, a=0, b=0, y=0, words=0):
    script.lines.append(f"op {CODES[name]} {logn} {a} {b} {y} 0 0 {words} 0 0 0")


def flush(script, name, logn, after, a=0, words=0):
    script.lines.append(f"flush {CODES[name]} {logn} {a} 0 0 0 0 {words} 0 0 {after}")


def stream(script, mode, values):
    script.lines.append(f"stream {mode} {len(values)}")
    script.lines.extend(f"{v:016x}" for v in values)


def f64_bits(value):
    return struct.unpack("<Q", struct.pack("<d", value))[0]


def plane_rows(logn):
    return max(1, (1 << logn) // base.ROW_WORDS)


def spot(rng, logn, planes, taken=()):
    """a base row on a multiple of the plane, clear of the regions taken"""
    span = plane_rows(logn)
    while True:
        start = rng.randrange(0, base.ROWS // span - planes + 1) * span
        if all(start + planes * span <= t0 or t1 <= start for t0, t1 in taken):
            return start, (start, start + planes * span)


# pairings

def small_poly(rng, n):
    return [rng.randrange(-40, 41) for _ in range(n)]


def check_facts(prime, rng, logn):
    """the NTT order of the design gives the field norm and the lift as pairings"""
    n = 1 << logn
    p = prime.p
    f = small_poly(rng, n)
    values = prime.evaluate([c % p for c in f])
    norm = prime.evaluate([c % p for c in field_norm(f)])
    if norm != [values[2 * i] * values[2 * i + 1] % p for i in range(n // 2)]:
        raise SystemExit(f"the field norm is not the pairing at logn {logn}")
    upper = small_poly(rng, n // 2)
    g = small_poly(rng, n)
    lifted = prime.evaluate([c % p for c in poly_mul(lift(upper), galois_conjugate(g))])
    upper_values = prime.evaluate([c % p for c in upper])
    g_values = prime.evaluate([c % p for c in g])
    if lifted != [upper_values[j >> 1] * g_values[j ^ 1] % p for j in range(n)]:
        raise SystemExit(f"the lift is not the pairing at logn {logn}")


def norm_case(script, rng, prime, logn, in_place):
    n = 1 << logn
    a = base.operand(rng, prime.p, n)
    a_at, region = spot(rng, logn, 1)
    y_at = a_at if in_place else spot(rng, logn - 1, 1, [region])[0]
    script.prime(prime)
    script.load(a_at, a)
    op(script, "norm", logn, a=a_at, y=y_at)
    expected = [prime.mont(a[2 * i], a[2 * i + 1]) for i in range(n // 2)]
    script.check(y_at, expected, f"norm logn {logn} {'in place' if in_place else 'apart'}")


def lift_case(script, rng, prime, logn, in_place):
    n = 1 << logn
    a = base.operand(rng, prime.p, n // 2)
    b = base.operand(rng, prime.p, n)
    a_at, a_region = spot(rng, logn - 1, 1)
    b_at, b_region = spot(rng, logn, 1, [a_region])
    y_at = b_at if in_place else spot(rng, logn, 1, [a_region, b_region])[0]
    script.prime(prime)
    script.load(a_at, a)
    script.load(b_at, b)
    op(script, "lift", logn, a=a_at, b=b_at, y=y_at)
    expected = [prime.mont(a[j >> 1], b[j ^ 1]) for j in range(n)]
    script.check(y_at, expected, f"lift logn {logn} {'in place' if in_place else 'apart'}")


def small_transform_cases(script, rng, prime):
    """the transforms of degree 2 as for every other degree, and at degree 1 the inverse, which
    is its scale pass alone, and the pointwise products"""
    base.transform_cases(script, rng, prime, 1, ["random", "zero", "top", "one"])
    p = prime.p
    for value in (0, 1, p - 1, rng.randrange(p)):
        at, other, y_at = rng.sample(range(base.ROWS), 3)
        factor = rng.randrange(p)
        script.load(at, [value])
        script.op("inv", 0, a=at, scale=base.R % p)
        script.check(at, [value], "inv logn 0")
        script.load(other, [factor])
        script.op("pmul", 0, a=at, b=other, y=y_at)
        script.check(y_at, [prime.mont(value, factor)], "pmul logn 0")
        script.op("pscale", 0, a=y_at, y=y_at, scale=factor)
        script.check(y_at, [prime.mont(prime.mont(value, factor), factor)], "pscale logn 0")


# approximations

def embed(rng, top, words):
    """a value of the given words whose top window is the value top"""
    shift = DIGIT * (words - min(WINDOW, words))
    return (top << shift) + rng.randrange(1 << shift) if shift else top


def special_tops(rng, words):
    """window values at the edges of the rounding and of the sign"""
    span = DIGIT * min(WINDOW, words) - 1
    limit = 1 << span
    tops = [0, 1, -1, limit - 1, -limit]
    if span > MANT + 1:
        for _ in range(3):
            length = rng.randrange(MANT + 2, span + 1)
            for mant in ((1 << (MANT - 1)) + 2 * rng.randrange(1 << (MANT - 2)),
                         (1 << (MANT - 1)) + 2 * rng.randrange(1 << (MANT - 2)) + 1, (1 << MANT) - 1):
                gap = length - MANT
                tie = (mant << gap) + (1 << (gap - 1))
                for top in (tie, tie - 1, tie + 1):
                    tops += [top, -top]
        # a sticky bit far below the rounding position, outside the three words of the window
        gap = span - MANT
        if gap > 2 * DIGIT + 2:
            tie = (((1 << (MANT - 1)) | 2) << gap) + (1 << (gap - 1))
            tops += [tie + 1, -(tie + 1), tie, -tie]
    # negative values whose low window words are zero, so that the negation carries through them
    for low_words in range(1, min(WINDOW, words)):
        room = span - DIGIT * low_words
        tops.append(-(rng.randrange(1, 1 << room) << (DIGIT * low_words)))
        tops.append(-(1 << (DIGIT * low_words)))
    return [t for t in tops if -limit <= t < limit]


def approx_values(rng, n, words, bits):
    """random values of the given bit length, with the special window values spread in"""
    bits = min(bits, DIGIT * words - 1)
    values = []
    for _ in range(n):
        length = rng.randrange(max(1, bits - 8), bits + 1)
        value = rng.randrange(1 << (length - 1), 1 << length)
        values.append(-value if rng.random() < 0.5 else value)
    specials = [embed(rng, t, words) for t in special_tops(rng, words)]
    rng.shuffle(specials)
    for index, value in enumerate(specials[:n]):
        values[rng.randrange(n) if index >= n // 2 else index] = value
    return values


def row_planes(values, words):
    """the word planes, each on whole rows, so that a plane below four words takes one row"""
    n = len(values)
    flat = base.planes(values, words, True)
    width = max(n, base.ROW_WORDS)
    out = []
    for plane in range(words):
        out += flat[plane * n:(plane + 1) * n] + [0] * (width - n)
    return out


def noisy_planes(rng, values, words):
    """the word planes, with bit 31 of every word set at random, which the approximation ignores"""
    out = row_planes(values, words)
    return [w | (rng.getrandbits(1) << DIGIT) if rng.random() < 0.3 else w for w in out]


def approx_case(script, rng, logn, words, bits):
    n = 1 << logn
    values = approx_values(rng, n, words, bits)
    a_at = spot(rng, logn, words)[0]
    script.load(a_at, noisy_planes(rng, values, words))
    expected = [f64_bits(v) for v in keygen.approximate(values, words, WINDOW)]
    for mode in (READY, STALL):
        stream(script, mode, expected)
        op(script, "approx", logn, a=a_at, words=words)


def schedule_widths(logn):
    """(words, bits) of the values that the reduction approximates at this degree"""
    widths = set()
    for key_logn in range(max(logn, MIN_LOGN), MAX_LOGN + 1):
        depth = key_logn - logn
        row = schedule.plan(key_logn).rows[depth]
        widths.add((row.fg_words, row.hi))
        bits = row.big_bits
        for step in row.steps:
            widths.add((step.words, bits))
            bits = step.bits
    return sorted(widths)


def approx_cases(script, rng, logn):
    room = base.ROWS // plane_rows(logn)
    widths = [w for w in schedule_widths(logn) if w[0] <= room]
    chosen = widths if len(widths) <= 6 else sorted(rng.sample(widths, 6))
    for words, bits in chosen:
        approx_case(script, rng, logn, words, bits)
    # every word count around the window, and the widest value of the schedule
    for words in (1, 2, 9, 10, 11, 314):
        if words <= room:
            approx_case(script, rng, logn, words, DIGIT * words - 1)


# memory clear

def clear_cases(script, rng):
    pattern = [rng.getrandbits(32) | 1 for _ in range(64)]
    script.load(0, pattern)
    script.load(base.ROWS - 16, pattern)
    # cut off after 57 cycles, so that the top rows still hold the pattern
    flush(script, "clear", base.MAX_LOGN, 57)
    script.check(base.ROWS - 16, pattern, "clear cut off by a flush")
    op(script, "clear", base.MAX_LOGN)
    # the rows read back just before hold the pattern in every bank
    script.lines.append("banks")
    script.check(0, [0] * (base.ROWS * base.ROW_WORDS), "clear of the whole memory")


def add(script, seed, logns):
    rng = random.Random(f"approx {seed}")
    primes = [base.Prime(p) for p in base.prime_list(2)] + [base.Prime(base.random_prime(rng))]
    pair_logns = ([1] if logns[0] <= 2 else []) + list(logns)
    for index, logn in enumerate(pair_logns):
        prime = primes[index % len(primes)]
        if logn <= 6:
            check_facts(prime, rng, logn)
        norm_case(script, rng, prime, logn, in_place=False)
        norm_case(script, rng, prime, logn, in_place=True)
        lift_case(script, rng, prime, logn, in_place=False)
        lift_case(script, rng, prime, logn, in_place=True)
    if logns[0] <= 2:
        small_transform_cases(script, rng, primes[2])
    for logn in pair_logns:
        approx_cases(script, rng, logn)
    # a stream cut off by a flush, then the same operation run whole
    logn = pair_logns[-1]
    words = 4
    values = approx_values(rng, 1 << logn, words, 100)
    script.load(0, row_planes(values, words))
    stream(script, CUT, [])
    flush(script, "approx", logn, 40, words=words)
    stream(script, READY, [f64_bits(v) for v in keygen.approximate(values, words, WINDOW)])
    op(script, "approx", logn, a=0, words=words)
    clear_cases(script, rng)
