#!/usr/bin/env python3
"""Write the rf_ntru testbench script and the lane vectors.

Primes are drawn at random among p = 1 mod 2^(MAX_LOGN + 1) below 2^31. Expected
transforms come from direct evaluation of the polynomial at the odd powers of the
root (output j at psi^(2 rev(j) + 1)), and expected inverses from the direct
inverse sum, so no butterfly code is shared with the design. Expected residues,
words and twiddle tables come from Python integers (x mod p, the digits of x and
powers of the root), never from the mixed-radix steps that the design runs."""

import argparse
import random
from pathlib import Path

import cases_approx
import cases_msub
import cases_conv

MAX_LOGN = 10
ROOT_ORDER = 2 << MAX_LOGN
R = 1 << 32
ROWS = 2 << MAX_LOGN
ROW_WORDS = 4
OPS = {"fwd": 0, "inv": 1, "pmul": 2, "pscale": 3, "twiddle": 4, "residue": 5, "crt": 6, "center": 7}
DIGIT_BITS = 31
DIGIT_MASK = (1 << DIGIT_BITS) - 1
ROOT_LOG = 11
CUT_CYCLES = 40
MSUB_CUT_CYCLES = 48
SMALL_PRIMES = [2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37]


def is_prime(value):
    if value < 2:
        return False
    for small in SMALL_PRIMES:
        if value % small == 0:
            return value == small
    odd, shift = value - 1, 0
    while odd % 2 == 0:
        odd, shift = odd // 2, shift + 1
    for base in SMALL_PRIMES:
        x = pow(base, odd, value)
        if x in (1, value - 1):
            continue
        for _ in range(shift - 1):
            x = x * x % value
            if x == value - 1:
                break
        else:
            return False
    return True


def random_prime(rng, low=ROOT_ORDER, high=1 << 31):
    while True:
        p = rng.randrange(low // ROOT_ORDER, high // ROOT_ORDER) * ROOT_ORDER + 1
        if p < high and is_prime(p):
            return p


def largest_prime():
    p = ((1 << 31) - 1) // ROOT_ORDER * ROOT_ORDER + 1
    while not is_prime(p):
        p -= ROOT_ORDER
    return p


def smallest_prime():
    p = ROOT_ORDER + 1
    while not is_prime(p):
        p += ROOT_ORDER
    return p


def root_of(p):
    """a primitive 2^(MAX_LOGN + 1)-th root of unity mod p"""
    for h in range(2, p):
        g = pow(h, (p - 1) // ROOT_ORDER, p)
        if pow(g, ROOT_ORDER // 2, p) == p - 1:
            return g
    raise ValueError(p)


def rev(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2) if bits else 0


class Prime:
    def __init__(self, p):
        self.p = p
        self.p0i = (-pow(p, -1, R)) % R
        self.rinv = pow(R, -1, p)
        self.g = root_of(p)
        # NTT_TW order over the largest degree, in Montgomery form
        self.table = [pow(self.g, rev(k, MAX_LOGN), p) * R % p for k in range(1 << MAX_LOGN)]

    def psi(self, logn):
        return pow(self.g, (1 << MAX_LOGN) >> logn, self.p)

    def mont(self, a, b):
        return a * b * self.rinv % self.p

    def evaluate(self, coefs):
        n = len(coefs)
        logn = n.bit_length() - 1
        psi = self.psi(logn)
        out = []
        for j in range(n):
            x = pow(psi, 2 * rev(j, logn) + 1, self.p)
            acc = 0
            for c in reversed(coefs):
                acc = (acc * x + c) % self.p
            out.append(acc)
        return out

    def interpolate(self, values):
        n = len(values)
        logn = n.bit_length() - 1
        psi_inv = pow(self.psi(logn), -1, self.p)
        n_inv = pow(n, -1, self.p)
        points = [pow(psi_inv, 2 * rev(j, logn) + 1, self.p) for j in range(n)]
        out = []
        for i in range(n):
            acc = sum(v * pow(x, i, self.p) for v, x in zip(values, points)) % self.p
            out.append(acc * n_inv % self.p)
        return out


def operand(rng, p, n, kind="random"):
    if kind == "zero":
        return [0] * n
    if kind == "top":
        return [p - 1] * n
    if kind == "one":
        return [1] * n
    special = [0, 1, p - 1]
    return [rng.choice(special) if rng.random() < 0.2 else rng.randrange(p) for _ in range(n)]


def rows_of(words):
    words = list(words)
    while len(words) % ROW_WORDS:
        words.append(0)
    return [words[i:i + ROW_WORDS] for i in range(0, len(words), ROW_WORDS)]


class Script:
    def __init__(self):
        self.lines = []

    def prime(self, prime):
        self.lines.append(f"prime {prime.p} {prime.p0i} {prime.rinv}")

    def load(self, row, words):
        rows = rows_of(words)
        self.lines.append(f"load {row} {len(rows)}")
        self.lines.extend(" ".join(f"{w:08x}" for w in r) for r in rows)

    def check(self, row, words, what):
        rows = rows_of(words)
        self.lines.append(f"check {row} {len(rows)} {what.replace(' ', '_')}")
        self.lines.extend(" ".join(f"{w:08x}" for w in r) for r in rows)

    def op(self, name, logn, a=0, b=0, y=0, tw=0, scale=0, words=0, bits=0, radix=0, size=0):
        self.lines.append(f"op {OPS[name]} {logn} {a} {b} {y} {tw} {scale} {words} {bits} {radix} {size}")

    def cut(self, after):
        """the next command is flushed after the given cycles, and the one after it is taken in
        the cycle after the flush"""
        self.lines.append(f"cut {after}")

    def flush(self, name, logn, after, a=0, tw=0, scale=0, y=None, words=0, radix=0):
        y = a if y is None else y
        self.lines.append(f"flush {OPS[name]} {logn} {a} 0 {y} {tw} {scale} {words} 0 {radix} {after}")


def place(rng, logn, count):
    """distinct bases, each a multiple of n words, and an even twiddle base"""
    span = max(1, (1 << logn) // ROW_WORDS)
    slots = rng.sample(range(ROWS // span), count)
    return [s * span for s in slots]


def transform_cases(script, rng, prime, logn, kinds):
    n = 1 << logn
    p = prime.p
    a_at, b_at, y_at, tw_at = place(rng, logn, 4)
    if tw_at % 2:
        tw_at -= 1 if tw_at > 0 else -1
    script.prime(prime)
    script.load(tw_at, prime.table[:n])
    scale = pow(n, -1, p) * R % p
    for kind in kinds:
        a = operand(rng, p, n, kind)
        b = operand(rng, p, n)
        # forward in place
        script.load(a_at, a)
        script.op("fwd", logn, a=a_at, tw=tw_at)
        ntt_a = prime.evaluate(a)
        script.check(a_at, ntt_a, f"fwd logn {logn} {kind}")
        # inverse in place, of values that are not a transform of anything loaded
        script.load(b_at, b)
        script.op("inv", logn, a=b_at, tw=tw_at, scale=scale)
        script.check(b_at, prime.interpolate(b), f"inv logn {logn} {kind}")
        # pointwise montgomery product into a third polynomial
        script.load(b_at, b)
        script.op("pmul", logn, a=a_at, b=b_at, y=y_at)
        script.check(y_at, [prime.mont(x, z) for x, z in zip(ntt_a, b)], f"pmul logn {logn} {kind}")
        # scaling by a constant, in place
        s = rng.choice([0, 1, p - 1, rng.randrange(p)])
        script.op("pscale", logn, a=y_at, y=y_at, scale=s)
        script.check(y_at, [prime.mont(prime.mont(x, z), s) for x, z in zip(ntt_a, b)],
                     f"pscale logn {logn} {kind}")
        # round trip back to a
        script.op("inv", logn, a=a_at, tw=tw_at, scale=scale)
        script.check(a_at, a, f"round trip logn {logn} {kind}")


def prime_list(count):
    """the first primes of the solver list, p = 1 mod 2^ROOT_LOG below 2^31, largest first"""
    out = []
    p = ((1 << 31) - 1) >> ROOT_LOG << ROOT_LOG | 1
    while len(out) < count:
        if is_prime(p):
            out.append(p)
        p -= 1 << ROOT_LOG
    return out


class Rows:
    """solver memory regions, each on a multiple of four rows"""

    def __init__(self):
        self.next = 0

    def take(self, rows):
        base = self.next
        self.next += (rows + 3) // 4 * 4
        if self.next > ROWS:
            raise SystemExit("conversion cases do not fit the solver memory")
        return base


def digits(value, words, signed):
    out = [(value >> (DIGIT_BITS * i)) & DIGIT_MASK for i in range(words)]
    if signed:
        out[-1] = (value >> (DIGIT_BITS * (words - 1))) & 0xFFFFFFFF
    return out


def planes(values, words, signed):
    """word-major planes: plane i holds word i of every coefficient"""
    per = [digits(v, words, signed) for v in values]
    return [per[c][i] for i in range(words) for c in range(len(values))]


def centered_words(value, words):
    out = digits(value, words, False)
    out[-1] |= (1 << DIGIT_BITS) if value < 0 else 0
    return out


def plane_rows(logn):
    return max(1, (1 << logn) // ROW_WORDS)


def twiddle_case(script, rng, prime, logn):
    n = 1 << logn
    rows = Rows()
    tw_at = rows.take(plane_rows(logn))
    a_at = rows.take(plane_rows(logn))
    script.prime(prime)
    script.load(tw_at, [rng.randrange(1 << 32) for _ in range(n)])
    script.op("twiddle", logn, tw=tw_at, scale=prime.g * R % prime.p)
    script.check(tw_at, prime.table[:n], f"twiddle logn {logn}")
    a = operand(rng, prime.p, n)
    script.load(a_at, a)
    script.op("fwd", logn, a=a_at, tw=tw_at)
    script.check(a_at, prime.evaluate(a), f"fwd on a built table logn {logn}")


def residue_case(script, rng, prime, logn, words, flush_after=0):
    n = 1 << logn
    p = prime.p
    top = 1 << (DIGIT_BITS * words - 1)
    special = [v for v in (-top, top - 1, 0, -1, 1, p, -p) if -top <= v < top]
    values = [rng.choice(special) if rng.random() < 0.25 else rng.randrange(-top, top) for _ in range(n)]
    rows = Rows()
    a_at = rows.take(words * plane_rows(logn))
    y_at = rows.take(plane_rows(logn))
    script.prime(prime)
    script.load(a_at, planes(values, words, True))
    radix = (1 << DIGIT_BITS) * R % p
    if flush_after:
        script.flush("residue", logn, flush_after, a=a_at, y=y_at, words=words, radix=radix)
    script.op("residue", logn, a=a_at, y=y_at, words=words, radix=radix)
    script.check(y_at, [v % p for v in values], f"residue logn {logn} words {words}")


def crt_case(script, rng, logn, count, bits, fit, in_place=False, over_residues=False):
    """count mixed-radix steps, then the centering against a bound of bits; the words can
    replace the residues plane by plane, and the centered words the words"""
    n = 1 << logn
    primes = [Prime(p) for p in prime_list(count)]
    product = 1
    for prime in primes:
        product *= prime.p
    half = (product - 1) // 2
    bound = 1 << bits
    if fit:
        special = [-bound, bound - 1, 0, -1, 1]
        values = [rng.choice(special) if rng.random() < 0.3 else rng.randrange(-bound, bound) for _ in range(n)]
    else:
        special = [bound, -bound - 1, half, -half, bound - 1]
        values = [rng.choice(special) if rng.random() < 0.3 else rng.randrange(-half, half + 1)
                  for _ in range(n)]
        values[rng.randrange(n)] = rng.choice([bound, -bound - 1])
    words = bits // DIGIT_BITS + 1
    rows = Rows()
    a_at = rows.take(count * plane_rows(logn))
    x_at = a_at if over_residues else rows.take(count * plane_rows(logn))
    vector_rows = (count + ROW_WORDS - 1) // ROW_WORDS
    vectors = [rows.take(vector_rows), rows.take(vector_rows)]
    y_at = x_at if in_place else rows.take(words * plane_rows(logn))
    residues = []
    for prime in primes:
        residues += [v % prime.p for v in values]
    script.load(a_at, residues)
    step_product = 1
    for j, prime in enumerate(primes):
        p = prime.p
        crt = pow(step_product % p, -1, p) if j else 1
        script.prime(prime)
        script.op("crt", logn, a=a_at, b=vectors[j % 2], y=x_at, tw=vectors[(j + 1) % 2], words=j,
                  scale=crt * R % p, radix=(1 << DIGIT_BITS) * R % p)
        step_product *= p
    script.check(x_at, planes([v % product for v in values], count, False), f"crt logn {logn} primes {count}")
    script.check(vectors[count % 2], digits(product, count, False), f"prime product of {count}")
    size = int(any(not -bound <= v < bound for v in values))
    script.op("center", logn, a=x_at, b=vectors[count % 2], y=y_at, words=count, bits=bits, size=size)
    expected = [centered_words(v, words) for v in values]
    script.check(y_at, [expected[c][i] for i in range(words) for c in range(n)],
                 f"center logn {logn} primes {count} bits {bits} size {size}")


def conversion_cases(script, rng, logns):
    solver_primes = [Prime(p) for p in prime_list(3)] + [Prime(random_prime(rng, low=1 << 30))]
    for index, logn in enumerate(logns):
        prime = solver_primes[index % len(solver_primes)]
        twiddle_case(script, rng, prime, logn)
        for words in (1, 2, 5) if logn <= 8 else (1, 3):
            residue_case(script, rng, solver_primes[(index + words) % len(solver_primes)], logn, words)
        counts = (1, 2, 3) if logn <= 8 else (2, 3)
        for count in counts:
            top = (math_product(count)).bit_length() - 2
            crt_case(script, rng, logn, count, top, fit=True, in_place=logn > 8, over_residues=count == 3)
            crt_case(script, rng, logn, count, rng.randrange(max(1, top - 40), top + 1), fit=False,
                     in_place=count == 2 or logn > 8)
    # more primes at small degrees: a bound that leaves whole sign words above it
    if logns[0] <= 4:
        residue_case(script, rng, solver_primes[0], 2, 12)
        crt_case(script, rng, 2, 12, 300, fit=True, in_place=True, over_residues=True)
        crt_case(script, rng, 2, 12, 250, fit=False)
        crt_case(script, rng, 4, 6, math_product(6).bit_length() - 2, fit=True, in_place=True)
    else:
        crt_case(script, rng, 2, 40, math_product(40).bit_length() - 2, fit=True)
        crt_case(script, rng, 5, 24, 700, fit=False)
        # the widest values of the schedule: 209 words, and 314 primes for 9706 bits
        residue_case(script, rng, solver_primes[1], 2, 209)
        crt_case(script, rng, 2, 314, 9706, fit=True, in_place=True, over_residues=True)


def cut_cases(script, rng, prime):
    """commands cut off by a flush in each of their first CUT_CYCLES cycles, each followed in
    the next cycle by a command whose result is checked"""
    logn = 4
    n = 1 << logn
    p = prime.p
    rows = Rows()
    tw_at, x_at, a_at, b_at, y_at = (rows.take(plane_rows(logn)) for _ in range(5))
    script.prime(prime)
    script.load(tw_at, prime.table[:n])
    script.load(x_at, operand(rng, p, n))
    a = operand(rng, p, n)
    b = operand(rng, p, n)
    script.load(a_at, a)
    script.load(b_at, b)
    product = [prime.mont(u, w) for u, w in zip(a, b)]
    for victim in ("fwd", "pmul"):
        for after in range(CUT_CYCLES):
            script.load(y_at, operand(rng, p, n))
            script.cut(after)
            if victim == "fwd":
                script.op("fwd", logn, a=x_at, tw=tw_at)
            else:
                script.op("pmul", logn, a=a_at, b=b_at, y=y_at)
            script.op("pmul", logn, a=a_at, b=b_at, y=y_at)
            script.check(y_at, product, f"pmul after a cut {victim} at cycle {after}")

    # residues of one word start on digit rounds, of five on the squarings
    for logn, words in ((4, 1), (2, 5)):
        n = 1 << logn
        solver = Prime(prime_list(1)[0])
        top = 1 << (DIGIT_BITS * words - 1)
        values = [rng.randrange(-top, top) for _ in range(n)]
        rows = Rows()
        a_at = rows.take(words * plane_rows(logn))
        y_at = rows.take(plane_rows(logn))
        radix = (1 << DIGIT_BITS) * R % solver.p
        script.prime(solver)
        script.load(a_at, planes(values, words, True))
        for after in range(CUT_CYCLES):
            script.cut(after)
            for _ in range(2):
                script.op("residue", logn, a=a_at, y=y_at, words=words, radix=radix)
            script.check(y_at, [v % solver.p for v in values],
                         f"residue logn {logn} words {words} after a cut at cycle {after}")

    # the centering reads a single row in every round
    logn = 4
    n = 1 << logn
    count = 3
    total = math_product(count)
    bits = total.bit_length() - 2
    words = bits // DIGIT_BITS + 1
    values = [rng.randrange(-(1 << bits), 1 << bits) for _ in range(n)]
    rows = Rows()
    x_at = rows.take(count * plane_rows(logn))
    v_at = rows.take(1)
    y_at = rows.take(words * plane_rows(logn))
    script.load(x_at, planes([v % total for v in values], count, False))
    script.load(v_at, digits(total, count, False))
    expected = [centered_words(v, words) for v in values]
    for after in range(CUT_CYCLES):
        script.cut(after)
        for _ in range(2):
            script.op("center", logn, a=x_at, b=v_at, y=y_at, words=count, bits=bits)
        script.check(y_at, [expected[c][i] for i in range(words) for c in range(n)],
                     f"center logn {logn} after a cut at cycle {after}")

    # the multiply-subtract up to its first result writes
    cases_msub.msub_cut(script, rng, 2, MSUB_CUT_CYCLES)


def math_product(count):
    value = 1
    for p in prime_list(count):
        value *= p
    return value


def lane_vectors(rng, primes, count):
    lines = []
    for _ in range(count):
        prime = rng.choice(primes)
        p = prime.p
        special = [0, 1, p - 1]
        u, v, w = (rng.choice(special) if rng.random() < 0.25 else rng.randrange(p) for _ in range(3))
        mode = rng.randrange(4)
        lines.append(f"{mode} {u:08x} {v:08x} {w:08x} {p:08x} {prime.p0i:08x} {prime.rinv:08x}")
    return lines


def build(seed, logns):
    rng = random.Random(seed)
    primes = [Prime(smallest_prime()), Prime(largest_prime())]
    primes += [Prime(random_prime(rng)) for _ in range(4)]
    primes += [Prime(random_prime(rng, low=1 << 30)) for _ in range(2)]
    check = primes[2]
    for logn in (2, 3, 4):
        a = operand(rng, check.p, 1 << logn)
        if check.interpolate(check.evaluate(a)) != a:
            raise SystemExit(f"direct evaluation and interpolation disagree at logn {logn}")
    script = Script()
    for index, logn in enumerate(logns):
        first = primes[index % len(primes)]
        kinds = ["random", "zero", "top", "one"] if logn <= 4 else ["random"]
        transform_cases(script, rng, first, logn, kinds)
        transform_cases(script, rng, primes[(index + 3) % len(primes)], logn, ["random"])
    conversion_cases(script, rng, logns)
    cases_conv.conversion_cases(script, rng, logns, Prime, prime_list)
    # an operation cut off by a flush, then the same operation run whole
    for logn, after in ((logns[-1], 57), (logns[0], 3)):
        prime = primes[1]
        n = 1 << logn
        a = operand(rng, prime.p, n)
        a_at, tw_at = 0, max(2, n // ROW_WORDS)
        script.prime(prime)
        script.load(tw_at, prime.table[:n])
        script.load(a_at, a)
        script.flush("inv", logn, after, a=a_at, tw=tw_at, scale=pow(n, -1, prime.p) * R % prime.p)
        script.load(a_at, a)
        script.op("fwd", logn, a=a_at, tw=tw_at)
        script.check(a_at, prime.evaluate(a), f"fwd after flush logn {logn}")
    residue_case(script, rng, Prime(prime_list(1)[0]), logns[-1], 3, flush_after=101)
    cut_cases(script, random.Random(seed + 200), primes[2])
    cases_approx.add(script, seed, logns)
    cases_msub.add_cases(script, random.Random(seed + 100), logns)
    script.lines.append("end")
    return script, lane_vectors(rng, primes, 4000)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--logn", type=int, nargs="+", default=list(range(2, 9)))
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    script, lanes = build(args.seed, args.logn)
    (out / "script.txt").write_text("\n".join(script.lines) + "\n")
    (out / "lane.txt").write_text("\n".join(lanes) + "\n")


if __name__ == "__main__":
    main()
